// Read burst splitter. AR requests enter a queue two deep, and each entry
// already holds the line visit that it presents next: its line, byte mask and
// slice, the record that the R channel needs later, and where the visit after
// it starts. The visit is worked out on the way into the queue, and again from
// the head when the head's line leaves, so a line request always leaves from
// flops at one line per cycle. A burst that fails the decode, or a line
// outside the host window, is presented for local completion instead.
module bth_port_rd_req
  import bth_pkg::*;
  import bth_port_pkg::*;
#(
    parameter int unsigned NUM_CTX = BUILD_CTX
) (
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic                         init_done,
    input  cfg_t                         cfg,
    // AR channel
    input  logic                         gpu_bth_arvalid,
    output logic                         bth_gpu_arready,
    input  axi_addr_t                    gpu_bth_ar,
    // Line visit
    output logic                         rd_port_line_valid,
    output logic        [  AXI_ID_W-1:0] rd_port_line_id,
    output line_addr_t                   rd_port_line_addr,
    output logic        [SLICE_ID_W-1:0] rd_port_line_slice,
    output byte_mask_t                   rd_port_line_mask,
    output ctx_t                         rd_port_line_ctx,
    output scope_e                       rd_port_line_scope,
    output slot_state_e                  rd_port_line_state,
    output rd_visit_t                    rd_port_line_visit,
    input  logic                         port_rd_line_fire
);

  localparam int unsigned PAGE_LINE_W = BURST_ADDR_W - LINE_OFFSET_W;

  // Burst fields that stay with every visit
  typedef struct packed {
    logic [AXI_ID_W-1:0]          id;
    logic [ADDR_W-1:BURST_ADDR_W] page;
    ctx_t                         ctx;
    scope_e                       scope;
    logic [AXI_SIZE_W-1:0]        size;
    logic [AXI_BURST_W-1:0]       burst;
    logic                         single;
    logic                         small_wrap;
    logic [WRAP_LOG_W-1:0]        wrap_log;
    slot_state_e                  state;
  } burst_t;

  // One queue entry: a burst and the visit it presents next
  typedef struct packed {
    burst_t                  burst;
    logic [PAGE_LINE_W-1:0]  line;
    logic [SLICE_ID_W-1:0]   slice;
    byte_mask_t              mask;
    rd_visit_t               record;
    logic [BURST_ADDR_W-1:0] next_address;
    logic [BEATS_W-1:0]      next_beats_minus_one;
  } entry_t;

  logic        push_fire;
  burst_info_t push_info;
  logic        push_in_host;
  burst_t      push_burst;
  entry_t      push_entry;

  logic        head_valid_q;
  entry_t      head_q;
  logic        spare_valid_q;
  entry_t      spare_q;
  entry_t      head_next_entry;
  entry_t      head_refill;
  entry_t      head_after_fire;
  entry_t      head_after_hold;
  logic        head_done;
  logic        head_free;

  // Bytes first to last of a line
  function automatic byte_mask_t byte_span(logic [LINE_OFFSET_W-1:0] first,
                                           logic [LINE_OFFSET_W-1:0] last);
    byte_mask_t mask;
    for (int i = 0; i < MASK_W; i++) begin
      mask[i] = LINE_OFFSET_W'(i) >= first && LINE_OFFSET_W'(i) <= last;
    end
    return mask;
  endfunction

  // Visit of a burst from a beat address, with the beats left from there less
  // one. A visit ends at the burst end if that falls inside the line, and at
  // the line end otherwise. The counts are kept less one so that no
  // increment stands in front of the test, and the byte of the last beat is
  // worked out in line bytes, which is exact when the burst ends in the line.
  function automatic entry_t visit_entry(burst_t burst, logic [BURST_ADDR_W-1:0] address,
                                         logic [BEATS_W-1:0] beats_minus_one);
    entry_t                     entry;
    logic   [LINE_OFFSET_W-1:0] offset;
    logic   [LINE_OFFSET_W-1:0] size_mask;
    logic   [LINE_OFFSET_W-1:0] room_minus_one;
    logic   [LINE_OFFSET_W-1:0] end_byte;
    logic   [LINE_OFFSET_W-1:0] first;
    logic   [LINE_OFFSET_W-1:0] last_byte;
    logic   [ BURST_ADDR_W-1:0] wrap_mask;
    logic   [ BURST_ADDR_W-1:0] next_line;
    logic   [ BURST_ADDR_W-1:0] next_address;
    logic   [ LINE_BEATS_W-1:0] visit_beats_minus_one;
    logic                       ends_here;
    logic                       last;

    offset = address[LINE_OFFSET_W-1:0];
    for (int i = 0; i < LINE_OFFSET_W; i++) begin
      size_mask[i] = i < int'(burst.size);
    end
    room_minus_one = ~offset >> burst.size;
    ends_here = beats_minus_one <= BEATS_W'(room_minus_one);
    end_byte = (offset | size_mask) + (LINE_OFFSET_W'(beats_minus_one) << burst.size);
    wrap_mask = (BURST_ADDR_W'(1) << burst.wrap_log) - BURST_ADDR_W'(1);
    next_line = {
      address[BURST_ADDR_W-1:LINE_OFFSET_W] + (BURST_ADDR_W - LINE_OFFSET_W)'(1), LINE_OFFSET_W'(0)
    };

    // Beats and the next address
    if (burst.single) begin
      visit_beats_minus_one = '0;
      last = beats_minus_one == '0;
      next_address = address;
    end else if (burst.small_wrap) begin
      visit_beats_minus_one = LINE_BEATS_W'(beats_minus_one);
      last = 1'b1;
      next_address = address;
    end else begin
      visit_beats_minus_one = ends_here ? LINE_BEATS_W'(beats_minus_one) : room_minus_one;
      last = ends_here;
      if (burst.burst == AXI_BURST_WRAP) begin
        next_address = (address & ~wrap_mask) | (next_line & wrap_mask);
      end else begin
        next_address = next_line;
      end
    end

    // Byte mask. A burst that failed the decode is completed in the port, so
    // its mask is never used, and the mask does not wait for the decode.
    first = offset;
    if (burst.burst == AXI_BURST_FIXED) begin
      last_byte = offset | size_mask;
    end else if (burst.small_wrap) begin
      first = offset & ~wrap_mask[LINE_OFFSET_W-1:0];
      last_byte = offset | wrap_mask[LINE_OFFSET_W-1:0];
    end else begin
      last_byte = ends_here ? end_byte : '1;
    end

    entry.burst = burst;
    entry.line = address[BURST_ADDR_W-1:LINE_OFFSET_W];
    entry.slice = line_slice({burst.page, address[BURST_ADDR_W-1:LINE_OFFSET_W]});
    entry.mask = byte_span(first, last_byte);
    entry.record = '{
        offset: offset,
        beats_minus_one: visit_beats_minus_one,
        size: burst.size,
        wrap_log: burst.small_wrap ? burst.wrap_log[2:0] : 3'(LINE_OFFSET_W),
        last: last
    };
    entry.next_address = next_address;
    // Beats left after a visit that does not end the burst, less one
    entry.next_beats_minus_one = burst.single ? beats_minus_one - BEATS_W'(1)
        : beats_minus_one + ~BEATS_W'(room_minus_one);
    return entry;
  endfunction

  // AR decode
  assign bth_gpu_arready = !spare_valid_q && init_done;
  assign push_fire = gpu_bth_arvalid && bth_gpu_arready;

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

  always_comb begin
    push_burst.id = gpu_bth_ar.id;
    push_burst.page = gpu_bth_ar.addr[ADDR_W-1:BURST_ADDR_W];
    push_burst.ctx = gpu_bth_ar.user.ctx;
    push_burst.scope = gpu_bth_ar.user.scope;
    push_burst.size = gpu_bth_ar.size;
    push_burst.burst = gpu_bth_ar.burst;
    push_burst.single = push_info.single;
    push_burst.small_wrap = push_info.small_wrap;
    push_burst.wrap_log = push_info.wrap_log;
    if (push_info.slverr) begin
      push_burst.state = SLOT_SLVERR;
    end else if (!push_in_host) begin
      push_burst.state = SLOT_DECERR;
    end else begin
      push_burst.state = SLOT_PENDING;
    end
  end

  assign push_entry = visit_entry(
      push_burst, gpu_bth_ar.addr[BURST_ADDR_W-1:0], BEATS_W'(gpu_bth_ar.len)
  );

  // Next visit of the head
  assign head_next_entry = visit_entry(
      head_q.burst, head_q.next_address, head_q.next_beats_minus_one
  );
  assign head_done = port_rd_line_fire && head_q.record.last;
  assign head_free = !head_valid_q || head_done;

  // Head
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_valid_q <= 1'b0;
    end else if (head_free) begin
      head_valid_q <= spare_valid_q || push_fire;
    end
  end

  // The line fire comes late from the crossbar, so it makes the last choice
  assign head_refill = spare_valid_q ? spare_q : push_entry;
  assign head_after_fire = head_q.record.last ? head_refill : head_next_entry;
  assign head_after_hold = head_valid_q ? head_q : head_refill;

  always_ff @(posedge clk) begin
    head_q <= port_rd_line_fire ? head_after_fire : head_after_hold;
  end

  // Spare, filled only while the head stays
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      spare_valid_q <= 1'b0;
    end else if (head_free || push_fire) begin
      spare_valid_q <= !head_free && push_fire;
    end
  end

  // Written on every push behind a valid head, and left unused when the head
  // frees in the same cycle, which keeps the line fire off this enable
  always_ff @(posedge clk) begin
    if (push_fire && head_valid_q) begin
      spare_q <= push_entry;
    end
  end

  // Line visit
  assign rd_port_line_valid = head_valid_q;
  assign rd_port_line_id = head_q.burst.id;
  assign rd_port_line_addr = {head_q.burst.page, head_q.line};
  assign rd_port_line_slice = head_q.slice;
  assign rd_port_line_mask = head_q.mask;
  assign rd_port_line_ctx = head_q.burst.ctx;
  assign rd_port_line_scope = head_q.burst.scope;
  assign rd_port_line_state = head_q.burst.state;
  assign rd_port_line_visit = head_q.record;

  logic unused_decode;
  assign unused_decode = ^{push_info.atomic, push_info.atom_wide, push_info.beats};

endmodule
