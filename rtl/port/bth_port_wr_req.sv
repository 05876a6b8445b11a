// Write burst gatherer. AW requests are decoded as they enter a queue two
// deep, and W beats of the head burst merge into a one-line buffer under their
// strobes. The line is presented when the burst leaves it or ends. The next
// beat is taken in the cycle the full buffer leaves, so a burst streams at one
// beat per cycle. Beats of a burst that fails the decode are taken and
// dropped, and the burst then presents one line for local completion.
module bth_port_wr_req
  import bth_pkg::*;
  import bth_port_pkg::*;
#(
    parameter int unsigned NUM_CTX = BUILD_CTX
) (
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic                            init_done,
    input  cfg_t                            cfg,
    // AW and W channels
    input  logic                            gpu_bth_awvalid,
    output logic                            bth_gpu_awready,
    input  axi_addr_t                       gpu_bth_aw,
    input  logic                            gpu_bth_wvalid,
    output logic                            bth_gpu_wready,
    input  logic        [   AXI_DATA_W-1:0] gpu_bth_wdata,
    input  logic        [   AXI_STRB_W-1:0] gpu_bth_wstrb,
    // Line
    output logic                            wr_port_line_valid,
    output logic        [     AXI_ID_W-1:0] wr_port_line_id,
    output line_addr_t                      wr_port_line_addr,
    output logic        [   SLICE_ID_W-1:0] wr_port_line_slice,
    output byte_mask_t                      wr_port_line_mask,
    output line_data_t                      wr_port_line_data,
    output ctx_t                            wr_port_line_ctx,
    output scope_e                          wr_port_line_scope,
    output slot_state_e                     wr_port_line_state,
    output logic                            wr_port_line_last,
    output logic                            wr_port_line_atomic,
    output atom_op_e                        wr_port_line_atom_op,
    output logic                            wr_port_line_atom_wide,
    output logic        [LINE_OFFSET_W-1:0] wr_port_line_atom_offset,
    input  logic                            port_wr_line_fire
);

  localparam int unsigned QUEUE_W = $bits(axi_addr_t) + $bits(burst_info_t) + 1;

  // Line buffer fields besides data and mask
  typedef struct packed {
    logic [AXI_ID_W-1:0]      id;
    line_addr_t               line_addr;
    logic [SLICE_ID_W-1:0]    slice;
    ctx_t                     ctx;
    scope_e                   scope;
    slot_state_e              state;
    logic                     last;
    logic                     atomic;
    atom_op_e                 atom_op;
    logic                     atom_wide;
    logic [LINE_OFFSET_W-1:0] atom_offset;
  } line_info_t;

  logic                           queue_push_ready;
  logic                           queue_valid;
  logic                           queue_pop;
  axi_addr_t                      queue_head;

  burst_info_t                    head_info;
  burst_info_t                    push_info;
  logic                           push_in_host;
  logic                           head_in_host;
  logic                           beat_first_q;
  logic        [BURST_ADDR_W-1:0] beat_address_q;
  logic        [     BEATS_W-1:0] beat_remaining_q;
  logic        [BURST_ADDR_W-1:0] beat_address;
  logic        [     BEATS_W-1:0] beat_remaining;
  logic        [BURST_ADDR_W-1:0] beat_next_address;
  logic                           beat_last;
  logic                           beat_line_end;
  logic                           beat_half;
  logic        [ LINE_OFFSET_W:0] beat_bytes;
  logic        [ LINE_OFFSET_W:0] beat_aligned;
  logic        [ LINE_OFFSET_W:0] beat_end;
  byte_mask_t                     beat_lanes;
  byte_mask_t                     beat_strobes;
  byte_mask_t                     beat_mask;
  logic                           beat_atomic_bad;
  logic        [BURST_ADDR_W-1:0] wrap_mask;
  logic        [BURST_ADDR_W-1:0] linear_address;
  logic                           w_fire;

  logic                           buffer_full_q;
  byte_mask_t                     buffer_mask_q;
  line_data_t                     buffer_data_q;
  line_info_t                     buffer_info_q;
  byte_mask_t                     merge_base_mask;
  byte_mask_t                     merge_mask;
  line_info_t                     merge_info;

  // AW queue
  assign bth_gpu_awready = queue_push_ready && init_done;

  // The burst is decoded, and its page checked against the host window, on
  // its way into the queue, to keep both off the path from the queue head to
  // the line buffer
  assign push_info = burst_decode(
      gpu_bth_aw.addr[BURST_ADDR_W-1:0],
      gpu_bth_aw.len,
      gpu_bth_aw.size,
      gpu_bth_aw.burst,
      gpu_bth_aw.user,
      1'b1,
      NUM_CTX
  );

  // A burst stays in one 4 KiB page, and the window may change only while no
  // GPU request is outstanding
  assign push_in_host = cfg_in_host(
      cfg, {gpu_bth_aw.addr[ADDR_W-1:BURST_ADDR_W], (BURST_ADDR_W - LINE_OFFSET_W)'(0)}
  );

  bth_port_queue #(
      .WIDTH(QUEUE_W)
  ) u_aw_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(gpu_bth_awvalid && init_done),
      .push_ready(queue_push_ready),
      .push_data ({gpu_bth_aw, push_info, push_in_host}),
      .pop_valid (queue_valid),
      .pop_ready (queue_pop),
      .pop_data  ({queue_head, head_info, head_in_host})
  );


  // W handshake
  assign bth_gpu_wready = init_done && queue_valid && (!buffer_full_q || port_wr_line_fire);
  assign w_fire = gpu_bth_wvalid && bth_gpu_wready;
  assign queue_pop = w_fire && beat_last;

  // Beat address
  assign beat_address = beat_first_q ? queue_head.addr[BURST_ADDR_W-1:0] : beat_address_q;
  assign beat_remaining = beat_first_q ? head_info.beats : beat_remaining_q;
  assign beat_last = beat_remaining == BEATS_W'(1);
  assign beat_half = beat_address[LINE_OFFSET_W-1];
  assign beat_bytes = size_bytes(queue_head.size);
  assign beat_aligned = {1'b0, beat_address[LINE_OFFSET_W-1:0]}
      & ~(beat_bytes - (LINE_OFFSET_W + 1)'(1));
  assign beat_end = beat_aligned + beat_bytes;
  assign beat_lanes = range_mask({1'b0, beat_address[LINE_OFFSET_W-1:0]}, beat_end);
  assign beat_strobes = beat_half ? {gpu_bth_wstrb, HALF_BYTES'(0)} : {HALF_BYTES'(0), gpu_bth_wstrb};
  assign beat_mask = head_info.slverr ? '0 : beat_lanes & beat_strobes;

  // An atomic must strobe exactly its operand bytes
  assign beat_atomic_bad = head_info.atomic && (beat_lanes != beat_strobes);

  // A FIXED burst ends its line at every beat, a WRAP inside one line only at
  // its last beat, and an INCR or wider WRAP when the next beat leaves the line
  assign beat_line_end = beat_last || (!head_info.slverr && (queue_head.burst == AXI_BURST_FIXED
      || (!head_info.small_wrap && beat_end[LINE_OFFSET_W])));

  assign wrap_mask = (BURST_ADDR_W'(1) << head_info.wrap_log) - BURST_ADDR_W'(1);
  assign linear_address = {beat_address[BURST_ADDR_W-1:LINE_OFFSET_W], LINE_OFFSET_W'(0)}
      + BURST_ADDR_W'(beat_end);

  always_comb begin
    if (queue_head.burst == AXI_BURST_FIXED) begin
      beat_next_address = beat_address;
    end else if (queue_head.burst == AXI_BURST_WRAP) begin
      beat_next_address = (beat_address & ~wrap_mask) | (linear_address & wrap_mask);
    end else begin
      beat_next_address = linear_address;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_first_q <= 1'b1;
    end else if (w_fire) begin
      beat_first_q <= beat_last;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_address_q   <= '0;
      beat_remaining_q <= '0;
    end else if (w_fire) begin
      beat_address_q   <= beat_next_address;
      beat_remaining_q <= beat_remaining - BEATS_W'(1);
    end
  end

  // Merge into the line buffer
  assign merge_base_mask = buffer_full_q ? '0 : buffer_mask_q;
  assign merge_mask = merge_base_mask | beat_mask;

  always_comb begin
    merge_info.id = queue_head.id;
    merge_info.line_addr = {
      queue_head.addr[ADDR_W-1:BURST_ADDR_W], beat_address[BURST_ADDR_W-1:LINE_OFFSET_W]
    };
    merge_info.slice = line_slice(merge_info.line_addr);
    merge_info.ctx = queue_head.user.ctx;
    merge_info.scope = queue_head.user.scope;
    merge_info.last = beat_last;
    merge_info.atomic = head_info.atomic;
    merge_info.atom_op = queue_head.user.atom_op;
    merge_info.atom_wide = head_info.atom_wide;
    merge_info.atom_offset = beat_address[LINE_OFFSET_W-1:0];
    if (head_info.slverr || beat_atomic_bad) begin
      merge_info.state = SLOT_SLVERR;
    end else if (!head_in_host) begin
      merge_info.state = SLOT_DECERR;
    end else if (merge_mask == '0) begin
      merge_info.state = SLOT_OKAY;
    end else begin
      merge_info.state = SLOT_PENDING;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      buffer_full_q <= 1'b0;
    end else if (w_fire || port_wr_line_fire) begin
      buffer_full_q <= w_fire && beat_line_end;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      buffer_mask_q <= '0;
    end else if (w_fire) begin
      buffer_mask_q <= merge_mask;
    end else if (port_wr_line_fire) begin
      buffer_mask_q <= '0;
    end
  end

  for (genvar lane = 0; lane < MASK_W; lane++) begin : g_lane
    always_ff @(posedge clk) begin
      if (w_fire && beat_mask[lane]) begin
        buffer_data_q[lane*8+:8] <= gpu_bth_wdata[(lane%HALF_BYTES)*8+:8];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      buffer_info_q <= '0;
    end else if (w_fire && beat_line_end) begin
      buffer_info_q <= merge_info;
    end
  end

  // Line
  assign wr_port_line_valid = buffer_full_q;
  assign wr_port_line_id = buffer_info_q.id;
  assign wr_port_line_addr = buffer_info_q.line_addr;
  assign wr_port_line_slice = buffer_info_q.slice;
  assign wr_port_line_mask = buffer_mask_q;
  assign wr_port_line_data = buffer_data_q;
  assign wr_port_line_ctx = buffer_info_q.ctx;
  assign wr_port_line_scope = buffer_info_q.scope;
  assign wr_port_line_state = buffer_info_q.state;
  assign wr_port_line_last = buffer_info_q.last;
  assign wr_port_line_atomic = buffer_info_q.atomic;
  assign wr_port_line_atom_op = buffer_info_q.atom_op;
  assign wr_port_line_atom_wide = buffer_info_q.atom_wide;
  assign wr_port_line_atom_offset = buffer_info_q.atom_offset;

  logic unused_queue;
  assign unused_queue = ^{head_info.single, queue_head.len};

endmodule
