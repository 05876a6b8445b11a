// Tag pipeline of one slice: tag read (S1), compare (S2) and commit (S3),
// one operation per cycle. A compare-stage operation moves on when the commit
// stage frees up, and reads its data bank on the way if the bank is free in
// that cycle; otherwise the commit stage reads it. The bank of an operation
// is known from its set alone, so bank conflicts with the commit stage and
// the fill engine are settled without waiting for the compare. The module
// also owns the generation, the tag write port and the init walk.
module bth_slice_tag_pipe
  import bth_pkg::*;
  import bth_slice_pkg::*;
(
    input  logic                    clk,
    input  logic                    rst_n,
    input  scope_slice_t            scope_slice_ctl,
    output gen_t                    gen,
    output logic                    init_done,
    // Arbitration stage
    input  logic                    arb_pipe_valid,
    input  slice_op_t               arb_pipe_op,
    input  logic                    arb_pipe_flush_replaced,
    input  logic                    arb_pipe_mshr_reserved,
    output logic                    pipe_arb_ready,
    output logic         [     1:0] pipe_loads_inflight,
    output logic         [     1:0] pipe_inv_inflight,
    // Range-walk range
    input  line_addr_t              inv_base,
    input  line_addr_t              inv_limit,
    // MSHR view and allocation
    output set_t                    lookup_set_s2,
    input  logic         [WAYS-1:0] lookup_pinned_s2,
    input  logic         [WAYS-1:0] lookup_pending_s2,
    input  mshr_id_t     [WAYS-1:0] lookup_index_s2,
    input  logic                    mshr_free_found,
    input  mshr_id_t                mshr_free_index,
    output logic                    pipe_reserved_s1,
    output logic                    pipe_reserved_s2,
    output logic                    mshr_alloc_valid,
    output mshr_id_t                mshr_alloc_index,
    output set_t                    mshr_alloc_set,
    output way_t                    mshr_alloc_way,
    output logic                    mshr_alloc_sys,
    output logic                    mshr_alloc_framed,
    // Commit stage
    output logic                    commit_valid_s3,
    output logic                    commit_phase_s3,
    output s3_cmd_t                 commit_cmd_s3,
    output logic                    commit_data_valid_s3,
    output logic                    commit_tag_yield_s3,
    output logic                    commit_bank_busy_s3,
    input  logic                    commit_step_s3,
    input  logic                    commit_final_s3,
    input  tag_write_t              commit_intended_write_s3,
    input  tag_write_t              commit_tag_write_s3,
    // Frames that took a new line, for the scan
    output logic                    tag_scan_replace_valid,
    output set_t                    tag_scan_replace_set,
    output way_t                    tag_scan_replace_way,
    // Store data staging read
    output stage_slot_t             stage_read_slot,
    // Data banks
    output logic                    bank_lookup_read,
    output bank_t                   bank_lookup_bank,
    output bank_row_t               bank_lookup_row,
    output logic                    bank_commit_read,
    output logic                    bank_commit_write,
    output bank_t                   bank_commit_bank,
    output bank_row_t               bank_commit_row,
    // Fill engine arbitration
    input  logic                    fill_bank_want,
    input  bank_t                   fill_bank,
    output logic                    fill_bank_grant,
    input  logic                    result_bank_reserve,
    input  bank_t                   result_bank,
    input  logic                    fill_tag_request,
    input  tag_write_t              fill_tag_write,
    output logic                    fill_tag_grant,
    // Atomic ALU stages
    input  logic                    atomic_read,
    input  bank_t                   atomic_read_bank,
    input  logic                    atomic_write,
    input  bank_t                   atomic_write_bank,
    input  logic                    atomic_busy_s4,
    input  set_t                    atomic_set_s4,
    input  logic                    atomic_busy_s5,
    input  set_t                    atomic_set_s5
);

  // Stage registers
  logic                   s1_valid_q;
  slice_op_t              s1_op_q;
  logic                   s2_valid_q;
  logic                   s2_first_q;
  slice_op_t              s2_op_q;
  logic                   s3_valid_q;
  logic                   s3_phase_q;
  s3_cmd_t                s3_cmd_q;
  logic                   s1_replaced_q;
  logic                   s2_replaced_q;

  gen_t                   gen_q;
  logic                   init_done_q;
  set_t                   init_set_q;
  logic                   fill_priority_q;

  s3_cmd_t                cmd_s2;
  tag_row_t               tag_view_s2;
  set_t                   s2_set;
  set_t                   s3_set;
  bank_t                  s2_bank;
  bank_t                  s3_bank;
  logic                   s2_needs_bank;
  logic                   s2_hold;
  logic                   atomic_hold_s2;
  logic                   s2_want_bank;
  logic                   s2_bank_ok;
  logic                   s2_advance;
  logic                   s2_read;
  logic                   s1_advance;
  logic                   s3_free_next;
  logic                   s3_write;
  logic                   s3_reread;
  logic                   s3_reread_go;
  logic                   s3_data_valid_q;
  logic       [BANKS-1:0] reserved_banks;
  logic                   bank_contended;
  tag_write_t             init_write;
  tag_write_t             fill_write_granted;
  tag_write_t             tag_port_write;
  logic                   replace_commit;
  logic                   replace_valid_q;
  set_t                   replace_set_q;
  way_t                   replace_way_q;
  logic                   s1_replace_hit;
  logic                   s2_replace_hit;
  logic                   s3_replace_hit;
  logic                   s1_replaced;
  logic                   s2_replaced;
  logic                   s1_reserved_q;
  logic                   s2_reserved_q;

  // Generation
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gen_q <= '0;
    end else if (scope_slice_ctl.gen_bump) begin
      gen_q <= gen_q + GEN_W'(1);
    end
  end

  assign gen = gen_q;

  // Init walk clears one set per cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_set_q  <= '0;
      init_done_q <= 1'b0;
    end else if (!init_done_q) begin
      init_set_q  <= init_set_q + SET_W'(1);
      init_done_q <= init_set_q == SET_W'(SETS - 1);
    end
  end

  assign init_done = init_done_q;

  always_comb begin
    init_write = '0;
    init_write.enable = !init_done_q;
    init_write.set = init_set_q;
    init_write.way_enable = '1;
    init_write.field_mask = FIELD_ALL;
    init_write.plru_enable = 1'b1;
  end

  logic unused_scope_fields;
  assign unused_scope_fields = ^{scope_slice_ctl.scrub_share, scope_slice_ctl.pass_start, scope_slice_ctl.pass_ctx,
                                 scope_slice_ctl.pass_all, scope_slice_ctl.epoch,
                                 scope_slice_ctl.epoch_shared, scope_slice_ctl.scrub_due,
                                 scope_slice_ctl.scrub_urgent};

  // Stage addresses
  assign s2_set = line_set(s2_op_q.line_addr);
  assign s3_set = line_set(s3_cmd_q.op.line_addr);
  assign s2_bank = set_bank(s2_set);
  assign s3_bank = set_bank(s3_set);

  always_comb begin
    case (s2_op_q.kind)
      OP_SCRUB: s2_needs_bank = 1'b0;
      default:  s2_needs_bank = 1'b1;
    endcase
  end

  // Commit stage occupancy and its bank. A held commit stage reads its bank
  // again every cycle, but it gives way to the fill engine, which must never
  // wait on the commit stage: the commit stage can wait on the link, and the
  // link on fills. A commit-stage write and the fill engine's result step do
  // hold their banks.
  assign s3_free_next = !s3_valid_q || commit_final_s3;
  assign s3_write = commit_step_s3 && !s3_phase_q && s3_cmd_q.data_write;
  assign s3_reread = s3_valid_q && !s3_phase_q && s3_cmd_q.data_read && !commit_step_s3;

  always_comb begin
    reserved_banks = '0;
    if (s3_write) begin
      reserved_banks[s3_bank] = 1'b1;
    end
    if (result_bank_reserve) begin
      reserved_banks[result_bank] = 1'b1;
    end
    if (atomic_read) begin
      reserved_banks[atomic_read_bank] = 1'b1;
    end
    if (atomic_write) begin
      reserved_banks[atomic_write_bank] = 1'b1;
    end
  end

  // A system-scope store settles its dirty bit late, so a younger operation
  // on the same set waits until that write is in the RAM
  assign s2_hold = (s3_valid_q && s3_cmd_q.sys_store_hit && s3_set == s2_set) || atomic_hold_s2;

  // A device-scope atomic writes its result two cycles after the commit
  // stage, so every operation on its set waits in compare until the write
  // is in the RAM. This orders the loads, stores and atomics behind it, and
  // keeps a victim writeback or a flush from reading the frame early.
  assign atomic_hold_s2 = (s3_valid_q && s3_cmd_q.atomic_perform && s3_set == s2_set)
      || (atomic_busy_s4 && atomic_set_s4 == s2_set) || (atomic_busy_s5 && atomic_set_s5 == s2_set);

  // Bank arbitration against the fill engine, alternating on contention
  assign s2_want_bank = s2_valid_q && s2_needs_bank && s3_free_next && !s2_hold;
  assign bank_contended = s2_want_bank && fill_bank_want && (s2_bank == fill_bank)
      && !reserved_banks[fill_bank];
  assign fill_bank_grant = fill_bank_want && !reserved_banks[fill_bank]
      && !(bank_contended && !fill_priority_q);
  assign s2_bank_ok = !s2_needs_bank
      || (!reserved_banks[s2_bank] && !(fill_bank_grant && fill_bank == s2_bank));
  assign s3_reread_go = s3_reread && !reserved_banks[s3_bank]
      && !(fill_bank_grant && fill_bank == s3_bank);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_priority_q <= 1'b0;
    end else if (bank_contended) begin
      fill_priority_q <= !fill_priority_q;
    end
  end

  // Bank data for the commit stage next cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s3_data_valid_q <= 1'b0;
    end else begin
      s3_data_valid_q <= s2_read || s3_reread_go;
    end
  end

  assign commit_data_valid_s3 = s3_data_valid_q;

  // A write without a read before it can find the fill engine's result step
  // on its bank
  assign commit_bank_busy_s3 = (result_bank_reserve && result_bank == s3_bank)
      || (atomic_read && atomic_read_bank == s3_bank)
      || (atomic_write && atomic_write_bank == s3_bank);

  // Advance. A compare stage that loses its bank still moves on, because
  // most lookups that find no MSHR free need no data, and the commit stage
  // reads the bank for the others. A held compare stage would cost a slot in
  // which a load could have taken an MSHR released meanwhile.
  assign s2_advance = s2_valid_q && s3_free_next && !s2_hold;
  assign s2_read = s2_advance && cmd_s2.data_read && s2_bank_ok;
  assign s1_advance = s1_valid_q && (!s2_valid_q || s2_advance);
  assign pipe_arb_ready = init_done_q && (!s1_valid_q || s1_advance);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid_q <= 1'b0;
    end else if (pipe_arb_ready) begin
      s1_valid_q <= arb_pipe_valid;
    end else if (s1_advance) begin
      s1_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (pipe_arb_ready && arb_pipe_valid) begin
      s1_op_q <= arb_pipe_op;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s2_valid_q <= 1'b0;
      s2_first_q <= 1'b0;
    end else begin
      s2_first_q <= s1_advance;
      if (s1_advance) begin
        s2_valid_q <= 1'b1;
      end else if (s2_advance) begin
        s2_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (s1_advance) begin
      s2_op_q <= s1_op_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s3_valid_q <= 1'b0;
      s3_phase_q <= 1'b0;
    end else if (s2_advance) begin
      s3_valid_q <= 1'b1;
      s3_phase_q <= 1'b0;
    end else if (commit_final_s3) begin
      s3_valid_q <= 1'b0;
      s3_phase_q <= 1'b0;
    end else if (commit_step_s3) begin
      s3_phase_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (s2_advance) begin
      s3_cmd_q <= cmd_s2;
    end
  end

  assign commit_valid_s3 = s3_valid_q;
  assign commit_phase_s3 = s3_phase_q;
  assign commit_cmd_s3   = s3_cmd_q;

  // Frame replacements. The commit stage writes a replacing tag in its first
  // step, and the scan hears of it in the next cycle. A flush operation
  // already past the scan's row masks is marked instead: in compare while the
  // replacement waits in the commit stage, and in the tag read and compare
  // stages from the cycle the scan hears of it.
  assign replace_commit  = commit_step_s3 && !s3_phase_q && s3_cmd_q.replace;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      replace_valid_q <= 1'b0;
    end else begin
      replace_valid_q <= replace_commit;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      replace_set_q <= '0;
      replace_way_q <= '0;
    end else if (replace_commit) begin
      replace_set_q <= s3_set;
      replace_way_q <= s3_cmd_q.way;
    end
  end

  assign tag_scan_replace_valid = replace_valid_q;
  assign tag_scan_replace_set = replace_set_q;
  assign tag_scan_replace_way = replace_way_q;

  assign s1_replace_hit = replace_valid_q && line_set(
      s1_op_q.line_addr
  ) == replace_set_q && s1_op_q.way == replace_way_q;
  assign s2_replace_hit = replace_valid_q && s2_set == replace_set_q
      && s2_op_q.way == replace_way_q;
  assign s3_replace_hit = s3_valid_q && !s3_phase_q && s3_cmd_q.replace && s3_set == s2_set
      && s3_cmd_q.way == s2_op_q.way;
  assign s1_replaced = s1_replaced_q || s1_replace_hit;
  assign s2_replaced = s2_replaced_q || s2_replace_hit;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_replaced_q <= 1'b0;
      s2_replaced_q <= 1'b0;
    end else begin
      s1_replaced_q <= pipe_arb_ready ? (arb_pipe_valid && arb_pipe_flush_replaced) : s1_replaced;
      s2_replaced_q <= s1_advance ? s1_replaced : s2_replaced;
    end
  end

  // Retries that may take the reserved MSHR
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_reserved_q <= 1'b0;
      s2_reserved_q <= 1'b0;
    end else begin
      if (pipe_arb_ready) begin
        s1_reserved_q <= arb_pipe_valid && arb_pipe_mshr_reserved;
      end else if (s1_advance) begin
        s1_reserved_q <= 1'b0;
      end
      if (s1_advance) begin
        s2_reserved_q <= s1_reserved_q;
      end else if (s2_advance) begin
        s2_reserved_q <= 1'b0;
      end
    end
  end

  assign pipe_reserved_s1 = s1_reserved_q;
  assign pipe_reserved_s2 = s2_reserved_q;

  // Operations in flight that may still push into the retry or revisit queues
  function automatic logic may_retry(slice_op_e kind);
    return kind == OP_LOAD || kind == OP_SYS_LOAD || kind == OP_ATOMIC || kind == OP_SYS_ATOMIC;
  endfunction

  always_comb begin
    pipe_loads_inflight = '0;
    pipe_inv_inflight   = '0;
    if (s1_valid_q && may_retry(s1_op_q.kind)) begin
      pipe_loads_inflight = pipe_loads_inflight + 2'd1;
    end
    if (s2_valid_q && may_retry(s2_op_q.kind)) begin
      pipe_loads_inflight = pipe_loads_inflight + 2'd1;
    end
    if (s3_valid_q && may_retry(s3_cmd_q.op.kind)) begin
      pipe_loads_inflight = pipe_loads_inflight + 2'd1;
    end
    if (s1_valid_q && s1_op_q.kind == OP_INV) begin
      pipe_inv_inflight = pipe_inv_inflight + 2'd1;
    end
    if (s2_valid_q && s2_op_q.kind == OP_INV) begin
      pipe_inv_inflight = pipe_inv_inflight + 2'd1;
    end
    if (s3_valid_q && s3_cmd_q.op.kind == OP_INV) begin
      pipe_inv_inflight = pipe_inv_inflight + 2'd1;
    end
  end

  // Tag write port: init walk, then the fill engine, which the commit stage
  // waits for
  assign fill_tag_grant = init_done_q;
  assign commit_tag_yield_s3 = fill_tag_request;

  always_comb begin
    fill_write_granted = fill_tag_write;
    fill_write_granted.enable = fill_tag_write.enable && fill_tag_grant;
    if (!init_done_q) begin
      tag_port_write = init_write;
    end else if (fill_write_granted.enable) begin
      tag_port_write = fill_write_granted;
    end else begin
      tag_port_write = commit_tag_write_s3;
    end
  end

  bth_slice_tag_array u_tag_array (
      .clk                 (clk),
      .rst_n               (rst_n),
      .tag_read_enable_s1  (s1_valid_q),
      .tag_read_set_s1     (line_set(s1_op_q.line_addr)),
      .view_first_s2       (s2_first_q),
      .view_capture_s2     (s2_valid_q && !s2_advance),
      .view_set_s2         (s2_set),
      .commit_write_s3     (commit_intended_write_s3),
      .commit_port_write_s3(commit_tag_write_s3),
      .fill_write          (fill_write_granted),
      .tag_view_s2         (tag_view_s2),
      .tag_write           (tag_port_write)
  );

  // Compare
  assign lookup_set_s2 = s2_set;

  bth_slice_tag_lookup u_lookup (
      .op_s2            (s2_op_q),
      .tag_view_s2      (tag_view_s2),
      .gen              (gen_q),
      .cam_pinned_s2    (lookup_pinned_s2),
      .cam_pending_s2   (lookup_pending_s2),
      .cam_index_s2     (lookup_index_s2),
      .mshr_free_found  (mshr_free_found),
      .mshr_free_index  (mshr_free_index),
      .inv_base         (inv_base),
      .inv_limit        (inv_limit),
      .flush_replaced_s2(s2_replaced || s3_replace_hit),
      .cmd_s2           (cmd_s2)
  );

  // MSHR allocation commits with the compare stage
  assign mshr_alloc_valid = s2_advance && cmd_s2.mshr_alloc;
  assign mshr_alloc_index = cmd_s2.mshr;
  assign mshr_alloc_set = s2_set;
  assign mshr_alloc_way = cmd_s2.way;
  assign mshr_alloc_sys = cmd_s2.mshr_sys;
  assign mshr_alloc_framed = cmd_s2.mshr_framed;

  // Bank accesses of the pipeline
  assign bank_lookup_read = s2_read;
  assign bank_lookup_bank = s2_bank;
  assign bank_lookup_row = frame_row(s2_set, cmd_s2.way);
  assign bank_commit_read = s3_reread_go;
  assign bank_commit_write = s3_write;
  assign bank_commit_bank = s3_bank;
  assign bank_commit_row = frame_row(s3_set, s3_cmd_q.way);

  // Staging read for the operation that holds the commit stage next cycle
  assign stage_read_slot = s2_advance ? s2_op_q.stage_slot : s3_cmd_q.op.stage_slot;

endmodule
