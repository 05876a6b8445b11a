// Slice-internal widths, operation structs and tag-row helpers
package bth_slice_pkg;
  import bth_pkg::*;

  // The helpers take whole structs and rows and read only the bits they need
  /* verilator lint_off UNUSEDSIGNAL */

  // Data banks are picked by the low set bits, so a bank conflict is known
  // from the set alone, before the tag compare.
  localparam int unsigned BANKS = 8;
  localparam int unsigned BANK_W = 3;
  localparam int unsigned BANK_ROWS = FRAMES / BANKS;
  localparam int unsigned BANK_ROW_W = 9;

  localparam int unsigned TAG_ENTRY_W = $bits(tag_entry_t);
  localparam int unsigned TAG_ROW_W = WAYS * TAG_ENTRY_W + PLRU_W;

  localparam int unsigned WAITERS = 6;
  localparam int unsigned WAITER_COUNT_W = 3;
  localparam int unsigned GENS = 1 << GEN_W;

  localparam int unsigned STAGE_SLOTS = 8;
  localparam int unsigned STAGE_SLOT_W = 3;

  // The pipeline holds at most RETRY_DEPTH entries in the retry queue, which
  // has one slot more so that a waiting head can always go to the back.
  localparam int unsigned RETRY_DEPTH = 16;
  localparam int unsigned RETRY_SLOTS = RETRY_DEPTH + 1;
  localparam int unsigned RETRY_SLOT_W = 5;
  localparam int unsigned RETRY_COUNT_W = 5;
  // A retry that has seen this many MSHR releases while it waits for a free
  // MSHR starves, and from then on a free MSHR is kept for it
  localparam int unsigned RETRY_STARVE_FREES = 64;
  localparam int unsigned RETRY_FREES_W = $clog2(RETRY_STARVE_FREES + 1);

  localparam int unsigned REVISIT_DEPTH = 4;
  localparam int unsigned REVISIT_COUNT_W = 3;

  // At most this many ways of a set may be pinned by MSHRs, which leaves a
  // victim for every store.
  localparam int unsigned PINNED_MAX = WAYS - 1;

  typedef logic [BANK_W-1:0] bank_t;
  typedef logic [BANK_ROW_W-1:0] bank_row_t;
  typedef logic [TAG_ROW_W-1:0] tag_row_t;
  typedef logic [PLRU_W-1:0] plru_t;
  typedef logic [STAGE_SLOT_W-1:0] stage_slot_t;

  typedef enum logic [3:0] {
    OP_LOAD       = 4'd0,
    OP_STORE      = 4'd1,
    OP_SYS_LOAD   = 4'd2,
    OP_SYS_STORE  = 4'd3,
    OP_ATOMIC     = 4'd4,
    OP_FLUSH      = 4'd5,
    OP_SCRUB      = 4'd6,
    OP_INV        = 4'd7,
    OP_SYS_ATOMIC = 4'd8
  } slice_op_e;

  // Atomic operands, taken from the addressed bytes when the request is
  // accepted: the operand (or compare value) and the swap value, each right
  // aligned
  typedef struct packed {
    atom_op_e                 op;
    logic                     wide;
    logic [LINE_OFFSET_W-1:0] offset;
    logic [63:0]              operand;
    logic [63:0]              swap;
  } atom_args_t;

  // One tag-pipeline operation. Flush, scrub and by-set range-walk
  // operations carry their set in the set bits of line_addr.
  typedef struct packed {
    slice_op_e   kind;
    ctx_t        ctx;
    line_addr_t  line_addr;
    way_t        way;
    byte_mask_t  mask;
    requester_t  requester;
    stage_slot_t stage_slot;
    logic        force_fetch;
    logic        inv_by_set;
    ctx_vec_t    pass_ctx;
    logic        pass_all;
    logic        scrub_last;
    atom_args_t  atom;
    logic        fill_failed;  // replay of an atomic whose fetch failed
  } slice_op_t;

  typedef struct packed {requester_t requester;} waiter_t;

  // MSHR payload row, one per MSHR
  typedef struct packed {
    line_addr_t                              line_addr;
    gen_t                                    gen;
    logic [WAITERS-1:0][$bits(waiter_t)-1:0] waiters;
    byte_mask_t                              keep;
  } mshr_row_t;

  typedef struct packed {
    logic       sys;
    logic       atomic;
    atom_args_t atom;
    ctx_t       ctx;
    line_addr_t line_addr;
    byte_mask_t mask;
    requester_t requester;
    logic       force_fetch;
    logic       wait_mshr;
  } retry_entry_t;

  // The MSHR release a retry entry waits for, kept in flops beside the
  // entry. Every release is matched against it, and the entry keeps whether
  // that fill failed. An entry waiting for a free MSHR counts the releases
  // it sees instead, up to its starvation.
  typedef struct packed {
    logic                     wait_release;
    mshr_id_t                 release_index;
    logic                     released;
    logic                     failed;
    logic                     wait_mshr;
    logic [RETRY_FREES_W-1:0] frees;
    logic                     starved;
  } retry_wait_t;

  // Range-walk check of one line, or of one way of a set
  typedef struct packed {
    logic       by_set;
    line_addr_t line_addr;
    way_t       way;
  } inv_check_t;

  // One write of the tag row. Ways in way_enable take entry under
  // field_mask; the scrub vectors clear full-valid, or valid and full-valid.
  typedef struct packed {
    logic            enable;
    set_t            set;
    logic [WAYS-1:0] way_enable;
    tag_entry_t      entry;
    tag_entry_t      field_mask;
    logic [WAYS-1:0] clear_full;
    logic [WAYS-1:0] clear_valid;
    logic            plru_enable;
    plru_t           plru;
  } tag_write_t;

  // What an operation does once it leaves the compare stage
  typedef struct packed {
    slice_op_t   op;
    way_t        way;
    logic        data_read;
    logic        data_write;
    logic        respond;
    rsp_status_e status;
    logic        respond_data;
    logic        partial_check;
    logic        writeback;
    line_addr_t  writeback_line;
    logic        poison;
    logic        read_request;
    logic        write_through;
    logic        acct_shared;
    ctx_t        acct_ctx;
    logic        from_pass;
    logic        from_inv;
    tag_write_t  tag_write;
    logic        stamp_gen;
    logic        old_dirty;
    ctx_t        old_owner;
    logic        old_shared;
    logic        new_dirty;
    ctx_t        new_owner;
    logic        new_shared;
    logic        sys_store_hit;
    logic        mark;
    logic        mshr_alloc;
    logic        mshr_sys;
    logic        mshr_framed;
    mshr_id_t    mshr;
    logic        keep_from_mask;
    logic        mshr_append;
    logic        mshr_gather;
    logic        retry;
    logic        retry_wait_mshr;
    logic        retry_wait_release;
    logic        revisit;
    logic        replace;             // a new line goes into the frame
    logic        flush_done;
    logic        atomic_perform;
    logic        alloc_waiter;
  } s3_cmd_t;

  // Device-scope atomic handed from the commit stage to the atomic ALU
  typedef struct packed {
    set_t        set;
    way_t        way;
    logic        old_dirty;
    logic [63:0] old_word;
    atom_args_t  atom;
  } atom_issue_t;

  // Tag field masks
  localparam tag_entry_t FIELD_ALL = '1;
  localparam tag_entry_t FIELD_VALID = '{
      tag: '0,
      valid: 1'b1,
      full_valid: 1'b0,
      gen: '0,
      owner: '0,
      shared: 1'b0,
      dirty: 1'b0,
      poison: 1'b0
  };
  localparam tag_entry_t FIELD_FULL_VALID = '{
      tag: '0,
      valid: 1'b0,
      full_valid: 1'b1,
      gen: '0,
      owner: '0,
      shared: 1'b0,
      dirty: 1'b0,
      poison: 1'b0
  };
  localparam tag_entry_t FIELD_FETCH = '{
      tag: '0,
      valid: 1'b0,
      full_valid: 1'b1,
      gen: '1,
      owner: '0,
      shared: 1'b0,
      dirty: 1'b0,
      poison: 1'b1
  };
  localparam tag_entry_t FIELD_DIRTY_STATE = '{
      tag: '0,
      valid: 1'b0,
      full_valid: 1'b0,
      gen: '0,
      owner: '1,
      shared: 1'b1,
      dirty: 1'b1,
      poison: 1'b0
  };
  localparam tag_entry_t FIELD_INVALIDATE = '{
      tag: '0,
      valid: 1'b1,
      full_valid: 1'b1,
      gen: '0,
      owner: '0,
      shared: 1'b1,
      dirty: 1'b1,
      poison: 1'b1
  };
  localparam tag_entry_t FIELD_POISON = '{
      tag: '0,
      valid: 1'b0,
      full_valid: 1'b0,
      gen: '0,
      owner: '0,
      shared: 1'b0,
      dirty: 1'b0,
      poison: 1'b1
  };

  function automatic bank_t set_bank(set_t set);
    return set[BANK_W-1:0];
  endfunction

  function automatic bank_row_t frame_row(set_t set, way_t way);
    return {set[SET_W-1:BANK_W], way};
  endfunction

  function automatic tag_entry_t row_way(tag_row_t row, way_t way);
    return row[int'(way)*TAG_ENTRY_W+:TAG_ENTRY_W];
  endfunction

  function automatic plru_t row_plru(tag_row_t row);
    return row[TAG_ROW_W-1-:PLRU_W];
  endfunction

  // Row data and bit mask of a tag write
  function automatic tag_row_t tag_write_data(tag_write_t write);
    tag_row_t data;
    data = '0;
    for (int way = 0; way < WAYS; way++) begin
      tag_entry_t entry;
      entry = write.way_enable[way] ? (write.entry & write.field_mask) : '0;
      if (write.clear_full[way] || write.clear_valid[way]) begin
        entry.full_valid = 1'b0;
      end
      if (write.clear_valid[way]) begin
        entry.valid = 1'b0;
      end
      data[way*TAG_ENTRY_W+:TAG_ENTRY_W] = entry;
    end
    data[TAG_ROW_W-1-:PLRU_W] = write.plru;
    return data;
  endfunction

  function automatic tag_row_t tag_write_mask(tag_write_t write);
    tag_row_t mask;
    mask = '0;
    for (int way = 0; way < WAYS; way++) begin
      tag_entry_t field;
      field = write.way_enable[way] ? write.field_mask : '0;
      if (write.clear_full[way]) begin
        field = field | FIELD_FULL_VALID;
      end
      if (write.clear_valid[way]) begin
        field = field | FIELD_VALID | FIELD_FULL_VALID;
      end
      mask[way*TAG_ENTRY_W+:TAG_ENTRY_W] = field;
    end
    mask[TAG_ROW_W-1-:PLRU_W] = {PLRU_W{write.plru_enable}};
    return mask;
  endfunction

  function automatic tag_row_t tag_row_apply(tag_row_t row, tag_write_t write);
    tag_row_t mask;
    mask = tag_write_mask(write);
    return (row & ~mask) | (tag_write_data(write) & mask);
  endfunction

  // Tree pseudo-LRU: bit 0 picks the half, bits 1-2 the pair, bits 3-6 the
  // way; a set bit points to the upper side as the next victim.
  function automatic plru_t plru_touch(plru_t plru, way_t way);
    plru_t next;
    next = plru;
    next[0] = !way[2];
    next[1+int'(way[2])] = !way[1];
    next[3+int'(way[2:1])] = !way[0];
    return next;
  endfunction

  // Victim by the tree, steered away from subtrees without a candidate
  function automatic way_t plru_victim(plru_t plru, logic [WAYS-1:0] candidates);
    logic [3:0] pair_any;
    logic [1:0] half_any;
    logic       half;
    logic       pair;
    logic       leaf;
    for (int pair_index = 0; pair_index < 4; pair_index++) begin
      pair_any[pair_index] = |candidates[2*pair_index+:2];
    end
    half_any[0] = |pair_any[1:0];
    half_any[1] = |pair_any[3:2];
    half = plru[0];
    if (!half_any[half]) begin
      half = !half;
    end
    pair = plru[1+int'(half)];
    if (!pair_any[{half, pair}]) begin
      pair = !pair;
    end
    leaf = plru[3+int'({half, pair})];
    if (!candidates[{half, pair, leaf}]) begin
      leaf = !leaf;
    end
    return {half, pair, leaf};
  endfunction

  function automatic way_t lowest_way(logic [WAYS-1:0] ways);
    way_t way;
    way = '0;
    for (int index = WAYS - 1; index >= 0; index--) begin
      if (ways[index]) begin
        way = way_t'(index);
      end
    end
    return way;
  endfunction

  function automatic logic [WAYS-1:0] way_bit(way_t way);
    return WAYS'(1) << way;
  endfunction

  function automatic line_data_t merge_bytes(line_data_t old_data, line_data_t new_data,
                                             byte_mask_t mask);
    line_data_t merged;
    for (int index = 0; index < LINE_BYTES; index++) begin
      merged[index*8+:8] = mask[index] ? new_data[index*8+:8] : old_data[index*8+:8];
    end
    return merged;
  endfunction

  // Operand bytes of an atomic in the line
  function automatic byte_mask_t atom_bytes(atom_args_t atom);
    return (atom.wide ? MASK_W'(8'hFF) : MASK_W'(4'hF)) << atom.offset;
  endfunction

  // Operand and swap value at the lanes where the home socket reads them
  function automatic line_data_t atom_line(atom_args_t atom);
    line_data_t line;
    for (int word = 0; word < LINE_W / 64; word++) begin
      if (atom.wide) begin
        line[word*64+:64] = (word % 2 == 1 && atom.op == ATOM_CAS) ? atom.swap : atom.operand;
      end else begin
        line[word*64+:64] = {
          (atom.op == ATOM_CAS) ? atom.swap[31:0] : atom.operand[31:0], atom.operand[31:0]
        };
      end
    end
    return line;
  endfunction

  function automatic acct_t make_acct(logic shared, ctx_t ctx, scope_slice_t ctl);
    acct_t acct;
    acct.shared = shared;
    acct.ctx = ctx;
    acct.epoch = shared ? ctl.epoch_shared : ctl.epoch[ctx];
    return acct;
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */

endpackage
