// Read burst splitter. AR requests are decoded as they enter a queue two deep,
// and the head is cut into line visits, one per cycle, each presented with its
// byte mask and the record that the R channel needs later. A burst that fails the decode, or a
// line outside the host window, is presented for local completion instead.
module bth_port_rd_req
  import bth_pkg::*;
  import bth_port_pkg::*;
#(
    parameter int unsigned NUM_CTX = BUILD_CTX
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       init_done,
    input  cfg_t                       cfg,
    // AR channel
    input  logic                       gpu_bth_arvalid,
    output logic                       bth_gpu_arready,
    input  axi_addr_t                  gpu_bth_ar,
    // Line visit
    output logic                       rd_port_line_valid,
    output logic        [AXI_ID_W-1:0] rd_port_line_id,
    output line_addr_t                 rd_port_line_addr,
    output byte_mask_t                 rd_port_line_mask,
    output ctx_t                       rd_port_line_ctx,
    output scope_e                     rd_port_line_scope,
    output slot_state_e                rd_port_line_state,
    output rd_visit_t                  rd_port_line_visit,
    input  logic                       port_rd_line_fire
);

  localparam int unsigned QUEUE_W = $bits(axi_addr_t) + $bits(burst_info_t) + 1;

  logic                           queue_push_ready;
  logic                           queue_valid;
  logic                           queue_pop;
  axi_addr_t                      queue_head;

  burst_info_t                    head_info;
  burst_info_t                    push_info;
  logic                           push_in_host;
  logic                           head_in_host;
  logic                           split_first_q;
  logic        [BURST_ADDR_W-1:0] split_address_q;
  logic        [     BEATS_W-1:0] split_remaining_q;
  logic        [BURST_ADDR_W-1:0] visit_address;
  logic        [     BEATS_W-1:0] visit_remaining;
  visit_t                         visit;

  // AR queue
  assign bth_gpu_arready = queue_push_ready && init_done;

  // The burst is decoded, and its page checked against the host window, on
  // its way into the queue, to keep both off the path from the queue head to
  // the line request
  assign push_info = burst_decode(
      gpu_bth_ar.addr[BURST_ADDR_W-1:0],
      gpu_bth_ar.len,
      gpu_bth_ar.size,
      gpu_bth_ar.burst,
      gpu_bth_ar.user,
      1'b0,
      NUM_CTX
  );

  // A burst stays in one 4 KiB page, and the window may change only while no
  // GPU request is outstanding
  assign push_in_host = cfg_in_host(
      cfg, {gpu_bth_ar.addr[ADDR_W-1:BURST_ADDR_W], (BURST_ADDR_W - LINE_OFFSET_W)'(0)}
  );

  bth_port_queue #(
      .WIDTH(QUEUE_W)
  ) u_ar_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(gpu_bth_arvalid && init_done),
      .push_ready(queue_push_ready),
      .push_data ({gpu_bth_ar, push_info, push_in_host}),
      .pop_valid (queue_valid),
      .pop_ready (queue_pop),
      .pop_data  ({queue_head, head_info, head_in_host})
  );

  // Split of the head
  assign visit_address = split_first_q ? queue_head.addr[BURST_ADDR_W-1:0] : split_address_q;
  assign visit_remaining = split_first_q ? head_info.beats : split_remaining_q;
  assign visit = burst_visit(
      visit_address,
      visit_remaining,
      queue_head.size,
      queue_head.burst,
      head_info.single,
      head_info.small_wrap,
      head_info.wrap_log
  );
  assign queue_pop = port_rd_line_fire && visit.last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      split_first_q <= 1'b1;
    end else if (port_rd_line_fire) begin
      split_first_q <= visit.last;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      split_address_q   <= '0;
      split_remaining_q <= '0;
    end else if (port_rd_line_fire) begin
      split_address_q   <= visit.next_address;
      split_remaining_q <= visit_remaining - visit.beats;
    end
  end

  // Line visit
  assign rd_port_line_valid = queue_valid;
  assign rd_port_line_id = queue_head.id;
  assign rd_port_line_addr = {
    queue_head.addr[ADDR_W-1:BURST_ADDR_W], visit_address[BURST_ADDR_W-1:LINE_OFFSET_W]
  };
  assign rd_port_line_mask = range_mask(visit.low, visit.high);
  assign rd_port_line_ctx = queue_head.user.ctx;
  assign rd_port_line_scope = queue_head.user.scope;
  assign rd_port_line_visit = visit_record(
      visit_address[LINE_OFFSET_W-1:0],
      visit.beats,
      visit.last,
      queue_head.size,
      head_info.small_wrap,
      head_info.wrap_log[2:0]
  );

  always_comb begin
    if (head_info.slverr) begin
      rd_port_line_state = SLOT_SLVERR;
    end else if (!head_in_host) begin
      rd_port_line_state = SLOT_DECERR;
    end else begin
      rd_port_line_state = SLOT_PENDING;
    end
  end

  logic unused_queue;
  assign unused_queue = ^{head_info.atomic, head_info.atom_wide, queue_head.len};

endmodule
