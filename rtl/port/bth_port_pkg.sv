// Port adapter types and AXI burst arithmetic
package bth_port_pkg;
  import bth_pkg::*;

  localparam int unsigned SLOT_W = RSP_SLOT_W;
  localparam int unsigned SLOTS = RSP_SLOTS;
  localparam int unsigned BEATS_W = AXI_LEN_W + 1;  // 1 to 256 beats
  localparam int unsigned BURST_ADDR_W = 12;  // address bits that move inside a legal burst
  localparam int unsigned LINE_BEATS_W = 6;  // up to 64 beats of one byte in a line
  localparam int unsigned WRAP_LOG_W = 4;
  localparam int unsigned MAX_SIZE = 5;  // 32 bytes, the data bus
  localparam int unsigned HALF_BYTES = AXI_STRB_W;  // 32

  // Slot state. The done states carry the response, ordered by severity.
  typedef enum logic [1:0] {
    SLOT_PENDING = 2'd0,
    SLOT_OKAY    = 2'd1,
    SLOT_SLVERR  = 2'd2,
    SLOT_DECERR  = 2'd3
  } slot_state_e;

  // Address channel as it is queued
  typedef struct packed {
    logic [AXI_ID_W-1:0]    id;
    addr_t                  addr;
    logic [AXI_LEN_W-1:0]   len;
    logic [AXI_SIZE_W-1:0]  size;
    logic [AXI_BURST_W-1:0] burst;
    axi_user_t              user;
  } axi_addr_t;

  // Burst attributes, decoded from the head of an address queue
  typedef struct packed {
    logic                  slverr;      // answered SLVERR without a slice
    logic                  single;      // one beat per line visit
    logic                  small_wrap;  // WRAP inside one line
    logic [WRAP_LOG_W-1:0] wrap_log;    // log2 of the WRAP container in bytes
    logic [BEATS_W-1:0]    beats;
    logic                  atomic;
    logic                  atom_wide;
  } burst_info_t;

  // R beats of one line visit, kept per slot
  typedef struct packed {
    logic [LINE_OFFSET_W-1:0] offset;           // address of the first beat in the line
    logic [LINE_BEATS_W-1:0]  beats_minus_one;
    logic [AXI_SIZE_W-1:0]    size;
    logic [2:0]               wrap_log;         // 6 when the visit never wraps
    logic                     last;             // last visit of the burst
  } rd_visit_t;

  // Old value of an atomic, waiting for the R channel
  typedef struct packed {
    logic [SLOT_W-1:0]   slot;
    logic [AXI_ID_W-1:0] id;
    logic                half;
  } atom_job_t;

  function automatic logic [LINE_OFFSET_W:0] size_bytes(logic [AXI_SIZE_W-1:0] size);
    return (LINE_OFFSET_W + 1)'(1) << size;
  endfunction

  // Bytes [low, high) of a line as a byte mask
  function automatic byte_mask_t range_mask(logic [LINE_OFFSET_W:0] low,
                                            logic [LINE_OFFSET_W:0] high);
    byte_mask_t mask;
    for (int i = 0; i < MASK_W; i++) begin
      mask[i] = (LINE_OFFSET_W + 1)'(i) >= low && (LINE_OFFSET_W + 1)'(i) < high;
    end
    return mask;
  endfunction

  // Decode of an address channel. Sizes above the bus, WRAP lengths other
  // than 2, 4, 8 or 16 beats, unaligned WRAP starts and INCR bursts across
  // 4 KiB break AXI and are answered SLVERR like the AxUSER errors.
  function automatic burst_info_t burst_decode(
      logic [BURST_ADDR_W-1:0] address, logic [AXI_LEN_W-1:0] len, logic [AXI_SIZE_W-1:0] size,
      logic [AXI_BURST_W-1:0] burst, axi_user_t user, logic is_write, int unsigned num_ctx);
    burst_info_t                    info;
    logic        [BURST_ADDR_W-1:0] size_mask;
    logic        [BURST_ADDR_W-1:0] aligned;
    logic        [BURST_ADDR_W+1:0] incr_last;
    logic        [             2:0] len_log;
    logic                           legal_axi;
    logic                           legal_user;
    logic                           legal_atomic;
    logic                           atomic;
    logic                           compare_swap;

    size_mask = (BURST_ADDR_W'(1) << size) - BURST_ADDR_W'(1);
    aligned = address & ~size_mask;
    info.beats = BEATS_W'(len) + BEATS_W'(1);

    // WRAP container
    case (len)
      8'd1: len_log = 3'd1;
      8'd3: len_log = 3'd2;
      8'd7: len_log = 3'd3;
      8'd15: len_log = 3'd4;
      default: len_log = 3'd0;
    endcase
    info.wrap_log = WRAP_LOG_W'(len_log) + WRAP_LOG_W'(size);
    incr_last = (BURST_ADDR_W + 2)'(address | size_mask) + ((BURST_ADDR_W + 2)'(len) << size);

    // AXI rules
    legal_axi = size <= AXI_SIZE_W'(MAX_SIZE) && burst != 2'b11;
    if (burst == AXI_BURST_WRAP) begin
      legal_axi = legal_axi && len_log != 3'd0 && aligned == address;
    end
    if (burst == AXI_BURST_INCR) begin
      legal_axi = legal_axi && incr_last < (BURST_ADDR_W + 2)'(1 << BURST_ADDR_W);
    end

    // AxUSER
    legal_user = 32'(user.ctx) < num_ctx && (user.scope == SCOPE_DEV || user.scope == SCOPE_SYS);
    atomic = 1'b0;
    legal_atomic = 1'b1;
    compare_swap = user.atom_op == ATOM_CAS;
    if (!is_write) begin
      legal_user = legal_user && user.atom_op == ATOM_NONE;
    end else if (user.atom_op > ATOM_CAS) begin
      legal_user = 1'b0;
    end else if (user.atom_op != ATOM_NONE) begin
      atomic = 1'b1;
      legal_atomic = len == '0 && burst == AXI_BURST_INCR && aligned == address;
      if (compare_swap) begin
        legal_atomic = legal_atomic && (size == 3'd3 || size == 3'd4);
      end else begin
        legal_atomic = legal_atomic && (size == 3'd2 || size == 3'd3);
      end
    end

    info.slverr = !(legal_axi && legal_user && legal_atomic);
    info.single = burst == AXI_BURST_FIXED || info.slverr;
    info.small_wrap = burst == AXI_BURST_WRAP && info.wrap_log <= WRAP_LOG_W'(LINE_OFFSET_W);
    info.atomic = atomic;
    info.atom_wide = compare_swap ? size == 3'd4 : size == 3'd3;
    return info;
  endfunction

  // Address of the next beat inside a line visit. The carry out of the line
  // is dropped on purpose: a visit ends at the line boundary.
  function automatic logic [LINE_OFFSET_W-1:0] beat_step(
      logic [LINE_OFFSET_W-1:0] offset, logic [AXI_SIZE_W-1:0] size, logic [2:0] wrap_log);
    logic [LINE_OFFSET_W-1:0] bytes;
    logic [LINE_OFFSET_W-1:0] linear;
    logic [LINE_OFFSET_W-1:0] wrap_mask;
    bytes = LINE_OFFSET_W'(1) << size;
    linear = (offset & ~(bytes - LINE_OFFSET_W'(1))) + bytes;
    wrap_mask = LINE_OFFSET_W'(((LINE_OFFSET_W + 1)'(1) << wrap_log) - (LINE_OFFSET_W + 1)'(1));
    return (offset & ~wrap_mask) | (linear & wrap_mask);
  endfunction

  // Visit record kept for the R channel
  function automatic rd_visit_t visit_record(
      logic [LINE_OFFSET_W-1:0] offset, logic [BEATS_W-1:0] beats, logic last,
      logic [AXI_SIZE_W-1:0] size, logic small_wrap, logic [2:0] wrap_log);
    rd_visit_t record;
    record.offset = offset;
    record.beats_minus_one = LINE_BEATS_W'(beats - BEATS_W'(1));
    record.size = size;
    record.wrap_log = small_wrap ? wrap_log : 3'(LINE_OFFSET_W);
    record.last = last;
    return record;
  endfunction

  function automatic logic [AXI_RESP_W-1:0] slot_resp(slot_state_e state);
    case (state)
      SLOT_SLVERR: return AXI_RESP_SLVERR;
      SLOT_DECERR: return AXI_RESP_DECERR;
      default:     return AXI_RESP_OKAY;
    endcase
  endfunction

  function automatic slot_state_e rsp_slot_state(rsp_status_e status);
    case (status)
      RSP_OK:     return SLOT_OKAY;
      RSP_DECERR: return SLOT_DECERR;
      default:    return SLOT_SLVERR;
    endcase
  endfunction

endpackage
