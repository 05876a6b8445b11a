// Shared widths, encodings and inter-unit structs
package bth_pkg;

  // Each unit uses its own subset of the shared constants, and the address
  // helpers take whole addresses or structs and read only the bits they need.
  /* verilator lint_off UNUSEDPARAM */
  /* verilator lint_off UNUSEDSIGNAL */

  // ---------------------------------------------------------------------------
  // Build selection
  // ---------------------------------------------------------------------------
`ifdef BTH_SMALL
  localparam int unsigned BUILD_PORTS = 2;
  localparam int unsigned BUILD_SLICES = 1;
  localparam int unsigned BUILD_LINKS = 1;
  localparam int unsigned BUILD_CTX = 8;
`else
  localparam int unsigned BUILD_PORTS = 4;
  localparam int unsigned BUILD_SLICES = 2;
  localparam int unsigned BUILD_LINKS = 2;
  localparam int unsigned BUILD_CTX = 16;
`endif

  // Index widths are fixed at the large build so that every struct has one
  // layout in both builds.
  localparam int unsigned MAX_PORTS = 4;
  localparam int unsigned MAX_SLICES = 2;
  localparam int unsigned MAX_LINKS = 2;
  localparam int unsigned MAX_CTX = 16;
  localparam int unsigned PORT_W = 2;
  localparam int unsigned SLICE_ID_W = 1;
  localparam int unsigned LINK_ID_W = 1;
  localparam int unsigned CTX_W = 4;

  // ---------------------------------------------------------------------------
  // Addresses and data
  // ---------------------------------------------------------------------------
  localparam int unsigned ADDR_W = 48;
  localparam int unsigned LINE_BYTES = 64;
  localparam int unsigned LINE_OFFSET_W = 6;
  localparam int unsigned LINE_ADDR_W = ADDR_W - LINE_OFFSET_W;  // 42
  localparam int unsigned LINE_W = LINE_BYTES * 8;  // 512
  localparam int unsigned MASK_W = LINE_BYTES;  // one bit per byte

  localparam int unsigned AXI_DATA_W = 256;
  localparam int unsigned AXI_STRB_W = AXI_DATA_W / 8;
  localparam int unsigned AXI_ID_W = 8;
  localparam int unsigned AXI_LEN_W = 8;
  localparam int unsigned AXI_SIZE_W = 3;
  localparam int unsigned AXI_BURST_W = 2;
  localparam int unsigned AXI_RESP_W = 2;
  localparam int unsigned AXI_USER_W = 10;
  localparam int unsigned AXI_BEATS_PER_LINE = LINE_W / AXI_DATA_W;  // 2

  localparam int unsigned MEM_DATA_W = 512;
  localparam int unsigned MEM_STRB_W = MEM_DATA_W / 8;
  localparam int unsigned MEM_ID_W = 6;

  localparam int unsigned APB_ADDR_W = 12;
  localparam int unsigned APB_DATA_W = 32;

  typedef logic [ADDR_W-1:0] addr_t;
  typedef logic [LINE_ADDR_W-1:0] line_addr_t;
  typedef logic [LINE_W-1:0] line_data_t;
  typedef logic [MASK_W-1:0] byte_mask_t;
  typedef logic [CTX_W-1:0] ctx_t;
  typedef logic [MAX_CTX-1:0] ctx_vec_t;

  // ---------------------------------------------------------------------------
  // Cache geometry
  // ---------------------------------------------------------------------------
  localparam int unsigned SETS = 512;
  localparam int unsigned SET_W = 9;
  localparam int unsigned WAYS = 8;
  localparam int unsigned WAY_W = 3;
  localparam int unsigned FRAMES = SETS * WAYS;  // 4096
  localparam int unsigned GROUPS = 64;
  localparam int unsigned GROUP_W = 6;
  localparam int unsigned SETS_PER_GROUP = SETS / GROUPS;  // 8
  localparam int unsigned FRAMES_PER_GROUP = SETS_PER_GROUP * WAYS;  // 64
  localparam int unsigned FRAME_IN_GROUP_W = 6;
  localparam int unsigned GEN_W = 4;
  localparam int unsigned PLRU_W = WAYS - 1;

  // The stored tag is every line-address bit above the set index. In the
  // two-slice build the set index starts at bit 1 and tag bit 0 holds line
  // bit 0, which the slice hash folds, so the tag is 33 bits in both builds.
  localparam int unsigned SLICE_SEL_W = (BUILD_SLICES > 1) ? 1 : 0;
  localparam int unsigned TAG_W = 33;

  typedef logic [SET_W-1:0] set_t;
  typedef logic [WAY_W-1:0] way_t;
  typedef logic [TAG_W-1:0] tag_t;
  typedef logic [GEN_W-1:0] gen_t;
  typedef logic [GROUP_W-1:0] group_t;
  localparam int unsigned GROUP_BIT_W = 3;
  typedef logic [GROUP_BIT_W-1:0] group_bit_t;

  localparam int unsigned MSHRS = 128;
  localparam int unsigned MSHR_W = 7;
  typedef logic [MSHR_W-1:0] mshr_id_t;

  // ---------------------------------------------------------------------------
  // Address hashing
  // ---------------------------------------------------------------------------
  // Slice: bit 0 of the line address folded with three tag bits, so that
  // consecutive lines alternate slices and power-of-two strides still spread.
  function automatic logic [SLICE_ID_W-1:0] line_slice(line_addr_t line_addr);
    if (BUILD_SLICES == 1) return '0;
    return line_addr[0] ^ line_addr[13] ^ line_addr[23] ^ line_addr[33];
  endfunction

  function automatic set_t line_set(line_addr_t line_addr);
    return set_t'(line_addr >> SLICE_SEL_W);
  endfunction

  function automatic tag_t line_tag(line_addr_t line_addr);
    if (SLICE_SEL_W > 0) return {line_addr[LINE_ADDR_W-1:SET_W+1], line_addr[0]};
    return line_addr[LINE_ADDR_W-1:SET_W];
  endfunction

  function automatic line_addr_t line_from_tag(tag_t tag, set_t set);
    if (SLICE_SEL_W > 0) return {tag[TAG_W-1:1], set, tag[0]};
    return {tag, set};
  endfunction

  function automatic group_t set_group(set_t set);
    return set[SET_W-1-:GROUP_W];
  endfunction

  function automatic logic [FRAME_IN_GROUP_W-1:0] frame_in_group(set_t set, way_t way);
    return {set[SET_W-GROUP_W-1:0], way};
  endfunction

  // Link compare hash of a line address, used by the link and inbound units.
  localparam int unsigned LINE_HASH_W = 20;
  typedef logic [LINE_HASH_W-1:0] line_hash_t;

  function automatic line_hash_t line_hash(line_addr_t line_addr);
    return line_addr[19:0] ^ {line_addr[39:20]} ^ {18'b0, line_addr[41:40]};
  endfunction

  // Write tracker compare key of a line address: the line hash with line
  // bits 31 to 20 above it. Lines that share a key share the hash, and lines
  // whose addresses differ only in bits 31 to 0 never share a key. At 32 bits
  // the keys of 128 trackers fill 4,096 flops, the most an array may hold
  // outside a macro.
  localparam int unsigned LINE_KEY_W = 32;
  typedef logic [LINE_KEY_W-1:0] line_key_t;

  function automatic line_key_t line_key(line_addr_t line_addr);
    return {line_addr[31:20], line_hash(line_addr)};
  endfunction

  // ---------------------------------------------------------------------------
  // GPU port encodings
  // ---------------------------------------------------------------------------
  typedef enum logic [1:0] {
    SCOPE_DEV = 2'd0,
    SCOPE_SYS = 2'd1
  } scope_e;

  typedef enum logic [3:0] {
    ATOM_NONE = 4'd0,
    ATOM_ADD  = 4'd1,
    ATOM_SMIN = 4'd2,
    ATOM_SMAX = 4'd3,
    ATOM_UMIN = 4'd4,
    ATOM_UMAX = 4'd5,
    ATOM_AND  = 4'd6,
    ATOM_OR   = 4'd7,
    ATOM_XOR  = 4'd8,
    ATOM_XCHG = 4'd9,
    ATOM_CAS  = 4'd10
  } atom_op_e;

  // AxUSER: [3:0] context, [5:4] scope, [9:6] atomic opcode (AWUSER only)
  typedef struct packed {
    atom_op_e atom_op;
    scope_e   scope;
    ctx_t     ctx;
  } axi_user_t;

  localparam logic [AXI_RESP_W-1:0] AXI_RESP_OKAY = 2'b00;
  localparam logic [AXI_RESP_W-1:0] AXI_RESP_EXOKAY = 2'b01;
  localparam logic [AXI_RESP_W-1:0] AXI_RESP_SLVERR = 2'b10;
  localparam logic [AXI_RESP_W-1:0] AXI_RESP_DECERR = 2'b11;

  localparam logic [AXI_BURST_W-1:0] AXI_BURST_FIXED = 2'b00;
  localparam logic [AXI_BURST_W-1:0] AXI_BURST_INCR = 2'b01;
  localparam logic [AXI_BURST_W-1:0] AXI_BURST_WRAP = 2'b10;

  // ---------------------------------------------------------------------------
  // Port to slice
  // ---------------------------------------------------------------------------
  localparam int unsigned RSP_SLOTS = 128;
  localparam int unsigned RSP_SLOT_W = 7;

  typedef struct packed {
    logic [PORT_W-1:0]     port;
    logic [RSP_SLOT_W-1:0] slot;
  } requester_t;

  typedef enum logic [1:0] {
    REQ_LOAD   = 2'd0,
    REQ_STORE  = 2'd1,
    REQ_ATOMIC = 2'd2
  } req_op_e;

  // An atomic carries its operand at the addressed bytes of data. A
  // compare-swap carries the compare value at those bytes and the swap value
  // in the operand-sized bytes just above them.
  typedef struct packed {
    req_op_e                  op;
    scope_e                   scope;
    ctx_t                     ctx;
    line_addr_t               line_addr;
    byte_mask_t               mask;
    line_data_t               data;
    atom_op_e                 atom_op;
    logic                     atom_wide;    // 64-bit operand
    logic [LINE_OFFSET_W-1:0] atom_offset;  // operand byte offset in the line
    requester_t               requester;
  } port_slice_req_t;

  typedef enum logic [1:0] {
    RSP_OK     = 2'd0,
    RSP_SLVERR = 2'd1,
    RSP_DECERR = 2'd2
  } rsp_status_e;

  // One response per request. A load returns the whole line, an atomic its
  // old value at the operand bytes, and a store only its status.
  typedef struct packed {
    requester_t  requester;
    rsp_status_e status;
    line_data_t  data;
  } slice_port_rsp_t;

  // ---------------------------------------------------------------------------
  // Write accounting
  // ---------------------------------------------------------------------------
  // Every masked write carries the counter it is charged to. A write counted
  // against the shared counter ignores ctx.
  typedef struct packed {
    logic shared;
    ctx_t ctx;
    logic epoch;
  } acct_t;

  typedef enum logic [1:0] {
    CMPL_OK       = 2'd0,
    CMPL_TIMEOUT  = 2'd1,
    CMPL_POISON   = 2'd2,
    CMPL_LINK_ERR = 2'd3
  } cmpl_status_e;  // numerically ordered by severity

  // ---------------------------------------------------------------------------
  // Slice to link
  // ---------------------------------------------------------------------------
  typedef enum logic [1:0] {
    LREQ_READ   = 2'd0,
    LREQ_WRITE  = 2'd1,
    LREQ_ATOMIC = 2'd2
  } lreq_kind_e;

  typedef struct packed {
    lreq_kind_e                kind;
    line_addr_t                line_addr;
    byte_mask_t                mask;
    line_data_t                data;
    logic                      poison;
    ctx_t                      ctx;
    acct_t                     acct;         // writes only
    logic [SLICE_ID_W-1:0]     slice;        // reads and atomics
    mshr_id_t                  mshr;         // reads and atomics
    atom_op_e                  atom_op;
    logic                      atom_wide;
    logic [LINE_OFFSET_W-1:0]  atom_offset;
  } slice_link_req_t;

  // Room in the slice-to-link crossbar, one bit per home link, from its
  // flops. A request may go to its link only with the queue open and the
  // intake of each answer class it counts in open.
  typedef struct packed {
    logic [BUILD_LINKS-1:0] queue_room;
    logic [BUILD_LINKS-1:0] fill_open;
    logic [BUILD_LINKS-1:0] ack_open;
  } lreq_room_t;

  // Read data and far-atomic results back to the owning MSHR
  typedef struct packed {
    logic [SLICE_ID_W-1:0] slice;
    mshr_id_t              mshr;
    cmpl_status_e          status;
    line_data_t            data;
  } link_slice_rsp_t;

  // Write acknowledgement (or timeout) back to the scope engine
  typedef struct packed {
    acct_t        acct;
    cmpl_status_e status;
  } link_scope_ack_t;

  // ---------------------------------------------------------------------------
  // Link messages
  // ---------------------------------------------------------------------------
  localparam int unsigned LINK_TAG_W = 8;  // [7] class (0 read, 1 write), [6:0] tracker
  localparam int unsigned TRACKERS = 128;
  localparam int unsigned TRACKER_W = 7;
  localparam int unsigned CREDIT_W = 8;

  typedef enum logic [3:0] {
    // bridge to socket
    MSG_RD       = 4'h1,  // coherent read of a line
    MSG_WR       = 4'h2,  // masked write
    MSG_ATOM     = 4'h3,  // far atomic
    MSG_LRST     = 4'h4,  // link reset
    MSG_HRD_DATA = 4'h5,  // host read data
    MSG_HWR_ACK  = 4'h6,  // host write acknowledgement
    MSG_HERR     = 4'h7,  // host access error
    // socket to bridge
    MSG_ACK      = 4'h8,  // write acknowledgement
    MSG_DATA     = 4'h9,  // read data or far-atomic old value
    MSG_ERR      = 4'hA,  // error for any request
    MSG_POISON   = 4'hB,  // data with poison
    MSG_LRST_ACK = 4'hC,  // link reset acknowledgement
    MSG_HRD      = 4'hD,  // host read of GPU memory
    MSG_HWR      = 4'hE   // host write of GPU memory
  } link_op_e;

  // One flit per message. A link-reset message and its acknowledgement carry
  // credit grants in data[31:0], one byte per class in channel order.
  typedef struct packed {
    link_op_e                 op;
    logic [LINK_TAG_W-1:0]    tag;
    line_addr_t               line_addr;
    byte_mask_t               mask;
    line_data_t               data;
    logic                     poison;  // MSG_WR of a poisoned line
    ctx_t                     ctx;
    atom_op_e                 atom_op;
    logic                     atom_wide;
    logic [LINE_OFFSET_W-1:0] atom_offset;
  } link_msg_t;

  // Error and drop report of a link, or of the host-access master, to the
  // control unit. The type codes are those of the ERR_INFO register.
  typedef enum logic [3:0] {
    LINK_ERR_NONE       = 4'd0,
    LINK_ERR_ANSWER     = 4'd1,
    LINK_ERR_POISON     = 4'd2,
    LINK_ERR_TIMEOUT    = 4'd3,
    LINK_ERR_FREE_TAG   = 4'd4,
    LINK_ERR_BEFORE_ACK = 4'd5,
    LINK_ERR_HOST_STRAY = 4'd6   // host-access master answer with nothing outstanding
  } link_err_type_e;

  typedef struct packed {
    link_err_type_e type_code;
    cmpl_status_e   status;
    ctx_t           ctx;
    line_addr_t     line_addr;
  } link_err_t;

  // ---------------------------------------------------------------------------
  // Scope operations and completions
  // ---------------------------------------------------------------------------
  typedef enum logic [1:0] {
    SOP_REL       = 2'd0,
    SOP_ACQ       = 2'd1,
    SOP_REL_ACQ   = 2'd2,
    SOP_INV_RANGE = 2'd3  // command queue only
  } scope_op_e;

  localparam int unsigned CMD_TAG_W = 8;
  localparam int unsigned LINES_W = 16;

  typedef struct packed {
    scope_op_e             op;
    logic                  all;  // every context
    ctx_t                  ctx;
    scope_e                scope;
    logic [CMD_TAG_W-1:0]  tag;
  } scope_op_t;

  typedef struct packed {
    scope_op_e            op;
    logic                 all;
    ctx_t                 ctx;
    scope_e               scope;
    logic [CMD_TAG_W-1:0] tag;
    line_addr_t           base;       // INV_RANGE only
    logic [31:0]          len_lines;  // INV_RANGE only
  } scope_cmd_t;

  typedef struct packed {
    logic [CMD_TAG_W-1:0] tag;
    cmpl_status_e         status;
    logic [LINES_W-1:0]   lines;  // saturates
  } cmpl_t;

  // ---------------------------------------------------------------------------
  // Scope engine and slices
  // ---------------------------------------------------------------------------
  // Broadcast from the engine to every slice
  typedef struct packed {
    logic [1:0] scrub_share;  // SCRUB register: one slot in 16 >> scrub_share
    logic     pass_start;     // pulse
    ctx_vec_t pass_ctx;       // contexts of the starting pass
    logic     pass_all;       // every group with a dirty frame
    ctx_vec_t epoch;          // current epoch of each context counter
    logic     epoch_shared;   // current epoch of the shared counter
    logic     gen_bump;       // pulse, every slice in the same cycle
    logic     scrub_due;      // scrub takes at least one slot in 16
    logic     scrub_urgent;   // an acquire waits on the scrub window
  } scope_slice_t;

  // Range walk, one operation per slice per handshake
  typedef struct packed {
    logic       by_set;     // walk the set in line_addr[SET_W-1:0]
    line_addr_t line_addr;  // line to check, or the set index
    line_addr_t base;       // range, inclusive
    line_addr_t limit;      // range, inclusive
  } inv_op_t;

  // Counter increment, sent in the cycle the dirty state is cleared
  typedef struct packed {
    acct_t acct;
    logic  from_pass;  // release pass flush
    logic  from_inv;   // range-walk writeback
  } acct_inc_t;

  // Per-slice status to the engine
  typedef struct packed {
    logic     init_done;
    ctx_vec_t ctx_clean;       // no dirty unshared frame of the context
    logic     shared_clean;    // no dirty shared frame
    gen_t     gen;             // current generation
    logic     scrub_wrap;      // pulse, a scrub pass completed
    gen_t     scrub_gen;       // generation current when that pass began
    logic     mshr_live;       // any live MSHR
    gen_t     mshr_oldest_gen; // generation of the oldest live device-scope MSHR
    logic     inv_idle;        // no range-walk operation or revisit left
  } slice_scope_t;

  // ---------------------------------------------------------------------------
  // Slice internals: tag pipeline and scan
  // ---------------------------------------------------------------------------
  typedef struct packed {
    tag_t tag;
    logic valid;
    logic full_valid;
    gen_t gen;
    ctx_t owner;
    logic shared;
    logic dirty;
    logic poison;
  } tag_entry_t;  // 46 bits

  // Every change of a frame's dirty state, owner or shared bit
  typedef struct packed {
    set_t set;
    way_t way;
    logic old_dirty;
    ctx_t old_owner;
    logic old_shared;
    logic new_dirty;
    ctx_t new_owner;
    logic new_shared;
  } dirty_upd_t;

  // Summary mark by a store, sent even when the frame was already dirty
  typedef struct packed {
    ctx_t   ctx;
    group_t group;
  } summary_mark_t;

  // Flush operation from the scan into the tag pipeline
  typedef struct packed {
    set_t     set;
    way_t     way;
    ctx_vec_t pass_ctx;
    logic     pass_all;
  } flush_op_t;

  // ---------------------------------------------------------------------------
  // Configuration, driven by the control unit
  // ---------------------------------------------------------------------------
  localparam int unsigned PAGE_W = ADDR_W - 12;  // 4 KiB granule
  localparam int unsigned TIMEOUT_W = 24;

  typedef struct packed {
    logic [1:0]           scrub_share; // scrub slots while due, one in 16 >> scrub_share
    logic [PAGE_W-1:0]    host_base;   // first host page
    logic [PAGE_W-1:0]    host_limit;  // last host page
    logic                 map_split;   // 0 interleave, 1 split at split_page
    logic [4:0]           ilv_bit;     // socket = line_addr[ilv_bit] when interleaved
    logic [PAGE_W-1:0]    split_page;  // first page of socket 1 when split
    logic [TIMEOUT_W-1:0] timeout;     // cycles, at least 64
  } cfg_t;

  localparam cfg_t CFG_RESET = '{
    scrub_share: 2'd0,
    host_base: '0,
    host_limit: '1,
    map_split: 1'b0,
    ilv_bit: 5'd6,
    split_page: '0,
    timeout: 24'd4096
  };

  function automatic logic cfg_in_host(cfg_t cfg, line_addr_t line_addr);
    logic [PAGE_W-1:0] page;
    page = line_addr[LINE_ADDR_W-1:12-LINE_OFFSET_W];
    return (page >= cfg.host_base) && (page <= cfg.host_limit);
  endfunction

  function automatic logic [LINK_ID_W-1:0] cfg_home_link(cfg_t cfg, line_addr_t line_addr);
    if (BUILD_LINKS == 1) return '0;
    if (cfg.map_split) return line_addr[LINE_ADDR_W-1:12-LINE_OFFSET_W] >= cfg.split_page;
    return line_addr[{1'b0, cfg.ilv_bit}];
  endfunction

  function automatic logic lreq_has_room(lreq_room_t room, cfg_t cfg, slice_link_req_t lreq);
    logic [LINK_ID_W-1:0] link;
    link = cfg_home_link(cfg, lreq.line_addr);
    return room.queue_room[link] && (lreq.kind == LREQ_WRITE || room.fill_open[link])
        && (lreq.kind == LREQ_READ || room.ack_open[link]);
  endfunction

  // Group bit that selects the home socket, or 0 when no group bit does. The
  // scan visits groups with this bit varying fastest.
  function automatic group_bit_t cfg_socket_group_bit(cfg_t cfg);
    int unsigned group_lsb;
    int unsigned ilv_bit;
    group_lsb = SLICE_SEL_W + SET_W - GROUP_W;
    ilv_bit = 32'(cfg.ilv_bit);
    if (BUILD_LINKS == 1 || cfg.map_split) return '0;
    if (ilv_bit < group_lsb || ilv_bit >= group_lsb + GROUP_W) return '0;
    return group_bit_t'(ilv_bit - group_lsb);
  endfunction

  // An engine may test an old epoch's counters for zero only this many
  // cycles after flipping it, which covers the epoch broadcast to the slices
  // and the increment path back.
  localparam int unsigned FLIP_SETTLE = 6;

  /* verilator lint_on UNUSEDSIGNAL */
  /* verilator lint_on UNUSEDPARAM */

endpackage
