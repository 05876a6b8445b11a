// Commit stage of the tag pipeline. With the bank data read by the compare
// stage it merges stores (the device-scope atomic ALU joins this merge), and
// in one step writes the tag, data, mask and MSHR payload, sends the link
// request, the response and the counter increment, and tells the scan. A load
// miss with a dirty victim takes a second step for its link read. The link
// request goes straight into the slice-to-link queue in the cycle of its step,
// so a step waits for that queue's room bits and for room in the response
// queue, both of which come from flops.
module bth_slice_data_commit
  import bth_pkg::*;
  import bth_slice_pkg::*;
#(
    parameter int unsigned SLICE_ID = 0
) (
    input  logic                                 clk,
    input  logic                                 rst_n,
    input  scope_slice_t                         scope_slice_ctl,
    input  gen_t                                 gen,
    // Commit stage
    input  logic                                 commit_valid_s3,
    input  logic                                 commit_phase_s3,
    input  s3_cmd_t                              commit_cmd_s3,
    input  logic                                 commit_data_valid_s3,
    input  logic                                 commit_tag_yield_s3,
    input  logic                                 commit_bank_busy_s3,
    output logic                                 commit_step_s3,
    output logic                                 commit_final_s3,
    output tag_write_t                           commit_intended_write_s3,
    output tag_write_t                           commit_tag_write_s3,
    // Data
    input  line_data_t                           bank_read_data,
    input  byte_mask_t                           bank_read_mask,
    input  line_data_t                           stage_read_data,
    output line_data_t                           bank_write_data,
    output byte_mask_t                           bank_write_mask,
    // MSHR
    output mshr_id_t                             count_index_s3,
    input  logic            [WAITER_COUNT_W-1:0] count_s3,
    input  logic                                 commit_live_s3,
    input  logic                                 mshr_busy_s3,
    input  logic                                 mshr_failed_s3,
    output logic                                 commit_alloc_s3,
    output logic                                 commit_alloc_waiter_s3,
    output logic                                 commit_alloc_device_s3,
    output logic                                 commit_append_s3,
    output mshr_id_t                             commit_index_s3,
    output logic                                 payload_write_enable,
    output mshr_id_t                             payload_write_index,
    output mshr_row_t                            payload_write_data,
    output mshr_row_t                            payload_write_mask,
    output logic                                 snoop_append_valid,
    output logic            [WAITER_COUNT_W-1:0] snoop_append_slot,
    output waiter_t                              snoop_append_waiter,
    output logic                                 snoop_gather_valid,
    output byte_mask_t                           snoop_gather_mask,
    // Queues
    output logic                                 retry_push_valid,
    output retry_entry_t                         retry_push,
    output retry_wait_t                          retry_push_wait,
    output logic                                 revisit_push_valid,
    output inv_check_t                           revisit_push,
    output mshr_id_t                             revisit_push_mshr,
    output logic                                 stage_release,
    output logic                                 scrub_wrap,
    // Scan
    output logic                                 tag_scan_upd_valid,
    output dirty_upd_t                           tag_scan_upd,
    output logic                                 tag_scan_mark_valid,
    output summary_mark_t                        tag_scan_mark,
    output logic                                 tag_scan_flush_done_valid,
    // Outputs
    output logic                                 commit_rsp_valid,
    output slice_port_rsp_t                      commit_rsp,
    input  logic                                 commit_rsp_room,
    output logic                                 slice_xbar_lreq_valid,
    output slice_link_req_t                      slice_xbar_lreq,
    input  lreq_room_t                           xbar_slice_lreq_room,
    input  cfg_t                                 cfg,
    output logic                                 slice_scope_inc_valid,
    output acct_inc_t                            slice_scope_inc,
    // Atomic ALU
    output logic                                 atomic_issue_valid,
    output atom_issue_t                          atomic_issue,
    input  logic                                 atomic_issue_ready
);

  s3_cmd_t         cmd;
  slice_op_t       op;
  set_t            set;
  byte_mask_t      old_mask;
  line_data_t      merged_data;
  byte_mask_t      sys_store_mask;
  logic            sys_store_dirty;
  logic            covered;
  byte_mask_t      check_mask;
  logic            partial_retry;
  logic            append_full;
  logic            two_step;
  logic            need_lreq;
  logic            need_rsp;
  logic            lreq_room;
  logic            rsp_free;
  logic            step;
  logic            data_ready;
  logic            tag_yield;
  logic            append_live;
  logic            first_step;
  logic            new_dirty;
  ctx_t            new_owner;
  logic            new_shared;
  logic            upd_changed;

  slice_link_req_t lreq_value;
  logic            rsp_load;
  acct_inc_t       inc_value;
  logic            flush_done_q;

  assign cmd = commit_cmd_s3;
  assign op  = cmd.op;
  assign set = line_set(op.line_addr);

  // Fields used by the compare stage and the arbitration stage only
  logic unused_fields;
  assign unused_fields = ^{cmd.data_read, cmd.data_write, cmd.mshr_framed, op.way, op.stage_slot, op.pass_ctx,
                           op.pass_all, op.fill_failed};

  // Step control
  assign two_step = cmd.writeback && cmd.read_request;
  assign need_lreq = commit_phase_s3 || cmd.writeback || cmd.read_request || cmd.write_through;
  assign need_rsp = !commit_phase_s3 && (cmd.respond || cmd.partial_check);
  assign rsp_free = commit_rsp_room;
  // A step needs the bank data read in the previous cycle, and gives the tag
  // port to a fill engine write
  assign data_ready = commit_phase_s3 || !cmd.data_read || commit_data_valid_s3;
  assign tag_yield = commit_tag_yield_s3 && !commit_phase_s3 && cmd.tag_write.enable;
  assign step = commit_valid_s3 && data_ready && !tag_yield
      && !(commit_bank_busy_s3 && !commit_phase_s3 && cmd.data_write) && (!need_lreq || lreq_room)
      && (!need_rsp || rsp_free) && (!cmd.atomic_perform || atomic_issue_ready);
  assign first_step = step && !commit_phase_s3;
  assign commit_step_s3 = step;
  assign commit_final_s3 = step && (commit_phase_s3 || !two_step);

  // Merges. The bank mask means something only while the frame is dirty.
  assign old_mask = cmd.old_dirty ? bank_read_mask : '0;
  assign merged_data = merge_bytes(bank_read_data, stage_read_data, op.mask);
  assign sys_store_mask = old_mask & ~op.mask;
  assign sys_store_dirty = sys_store_mask != '0;
  assign check_mask = (op.kind == OP_ATOMIC) ? atom_bytes(op.atom) : op.mask;
  assign covered = (check_mask & ~bank_read_mask) == '0;
  assign partial_retry = cmd.partial_check && !covered;
  assign append_full = count_s3 >= WAITER_COUNT_W'(WAITERS);
  assign append_live = commit_live_s3 && !append_full;

  always_comb begin
    bank_write_data = merged_data;
    if (op.kind == OP_STORE && cmd.stamp_gen) begin
      bank_write_mask = op.mask;
    end else if (op.kind == OP_STORE) begin
      bank_write_mask = old_mask | op.mask;
    end else begin
      bank_write_mask = sys_store_mask;
    end
  end

  // Tag write: the generation stamp is taken now, the system-scope store's
  // dirty state from the mask
  always_comb begin
    commit_intended_write_s3 = cmd.tag_write;
    commit_intended_write_s3.enable = commit_valid_s3 && cmd.tag_write.enable;
    if (cmd.stamp_gen) begin
      commit_intended_write_s3.entry.gen = gen;
    end

    commit_tag_write_s3 = commit_intended_write_s3;
    commit_tag_write_s3.enable = first_step && cmd.tag_write.enable && !partial_retry;
    if (cmd.sys_store_hit) begin
      commit_tag_write_s3.entry.dirty  = sys_store_dirty;
      commit_tag_write_s3.entry.shared = sys_store_dirty && cmd.old_shared;
    end
  end

  // Dirty-state update for the scan
  always_comb begin
    new_dirty  = cmd.new_dirty;
    new_owner  = cmd.new_owner;
    new_shared = cmd.new_shared;
    if (cmd.sys_store_hit) begin
      new_dirty  = sys_store_dirty;
      new_shared = sys_store_dirty && cmd.old_shared;
    end
    // A replacement always reports, even where the dirty state looks the
    // same, so that the scan keeps the row of the new line's dirty frame
    upd_changed = (cmd.old_dirty || new_dirty) && (cmd.replace || (cmd.old_dirty != new_dirty)
        || (cmd.old_owner != new_owner) || (cmd.old_shared != new_shared));

    tag_scan_upd = '0;
    tag_scan_upd.set = set;
    tag_scan_upd.way = cmd.way;
    tag_scan_upd.old_dirty = cmd.old_dirty;
    tag_scan_upd.old_owner = cmd.old_owner;
    tag_scan_upd.old_shared = cmd.old_shared;
    tag_scan_upd.new_dirty = new_dirty;
    tag_scan_upd.new_owner = new_owner;
    tag_scan_upd.new_shared = new_shared;
  end

  assign tag_scan_upd_valid = first_step && upd_changed && !partial_retry;
  assign tag_scan_mark_valid = first_step && cmd.mark && !partial_retry;
  assign tag_scan_mark.ctx = op.ctx;
  assign tag_scan_mark.group = set_group(set);

  // MSHR payload: allocation row, appended waiter or gathered keep bytes
  assign count_index_s3 = cmd.mshr;
  assign commit_index_s3 = cmd.mshr;
  assign commit_alloc_s3 = first_step && cmd.mshr_alloc;
  assign commit_alloc_waiter_s3 = cmd.alloc_waiter;
  assign commit_alloc_device_s3 = !cmd.mshr_sys;
  assign commit_append_s3 = first_step && cmd.mshr_append && append_live;

  always_comb begin
    waiter_t waiter;
    waiter.requester = op.requester;

    payload_write_enable = first_step && (cmd.mshr_alloc || (cmd.mshr_gather && commit_live_s3)
        || (cmd.mshr_append && append_live));
    payload_write_index = cmd.mshr;
    payload_write_data = '0;
    payload_write_mask = '0;
    if (cmd.mshr_alloc) begin
      payload_write_data.line_addr = op.line_addr;
      payload_write_data.gen = gen;
      payload_write_data.waiters[0] = op.requester;
      payload_write_data.keep = cmd.keep_from_mask ? bank_read_mask : '0;
      payload_write_mask = '1;
    end else if (cmd.mshr_append) begin
      for (int slot = 0; slot < WAITERS; slot++) begin
        if (count_s3 == WAITER_COUNT_W'(slot)) begin
          payload_write_data.waiters[slot] = waiter;
          payload_write_mask.waiters[slot] = '1;
        end
      end
    end else begin
      payload_write_data.keep = '1;
      payload_write_mask.keep = op.mask;
    end

    snoop_append_waiter = waiter;
  end

  assign snoop_append_valid = commit_append_s3;
  assign snoop_append_slot = count_s3;
  assign snoop_gather_valid = first_step && cmd.mshr_gather && commit_live_s3;
  assign snoop_gather_mask = op.mask;

  // Retry and revisit
  assign retry_push_valid = first_step
      && (cmd.retry || partial_retry || (cmd.mshr_append && !append_live));

  always_comb begin
    retry_push = '0;
    retry_push.sys = op.kind == OP_SYS_LOAD || op.kind == OP_SYS_ATOMIC;
    retry_push.atomic = op.kind == OP_ATOMIC || op.kind == OP_SYS_ATOMIC;
    retry_push.atom = op.atom;
    retry_push.ctx = op.ctx;
    retry_push.line_addr = op.line_addr;
    retry_push.mask = op.mask;
    retry_push.requester = op.requester;
    retry_push.force_fetch = op.force_fetch || partial_retry;
    retry_push.wait_mshr = cmd.retry_wait_mshr;

    // The MSHR may already be gone, released by the fill the entry waits for
    retry_push_wait = '0;
    retry_push_wait.wait_release = cmd.retry_wait_release || cmd.mshr_append;
    retry_push_wait.release_index = cmd.mshr;
    retry_push_wait.released = !mshr_busy_s3;
    retry_push_wait.failed = mshr_failed_s3;
  end

  assign revisit_push_valid = first_step && cmd.revisit;
  assign revisit_push.by_set = op.inv_by_set;
  assign revisit_push.line_addr = op.line_addr;
  assign revisit_push.way = cmd.way;
  assign revisit_push_mshr = cmd.mshr;

  assign stage_release = commit_final_s3 && (op.kind == OP_STORE || op.kind == OP_SYS_STORE);
  assign scrub_wrap = first_step && op.kind == OP_SCRUB && op.scrub_last;

  // Link request: writeback or write-through in the first step, read last
  always_comb begin
    lreq_value = '0;
    lreq_value.slice = SLICE_ID_W'(SLICE_ID);
    if (!commit_phase_s3 && cmd.writeback) begin
      lreq_value.kind = LREQ_WRITE;
      lreq_value.line_addr = cmd.writeback_line;
      lreq_value.mask = bank_read_mask;
      lreq_value.data = bank_read_data;
      lreq_value.poison = cmd.poison;
      lreq_value.ctx = cmd.acct_ctx;
      lreq_value.acct = make_acct(cmd.acct_shared, cmd.acct_ctx, scope_slice_ctl);
      // Marks the write that a far atomic follows, so that the link can
      // hold the atomic back if the write fails
      if (op.kind == OP_SYS_ATOMIC) begin
        lreq_value.atom_op = op.atom.op;
      end
    end else if (!commit_phase_s3 && cmd.write_through) begin
      lreq_value.kind = LREQ_WRITE;
      lreq_value.line_addr = op.line_addr;
      lreq_value.mask = op.mask;
      lreq_value.data = stage_read_data;
      lreq_value.ctx = op.ctx;
      lreq_value.acct = make_acct(cmd.acct_shared, op.ctx, scope_slice_ctl);
    end else if (op.kind == OP_SYS_ATOMIC) begin
      lreq_value.kind = LREQ_ATOMIC;
      lreq_value.line_addr = op.line_addr;
      lreq_value.mask = op.mask;
      lreq_value.data = atom_line(op.atom);
      lreq_value.ctx = op.ctx;
      lreq_value.mshr = cmd.mshr;
      lreq_value.atom_op = op.atom.op;
      lreq_value.atom_wide = op.atom.wide;
      lreq_value.atom_offset = op.atom.offset;
    end else begin
      lreq_value.kind = LREQ_READ;
      lreq_value.line_addr = op.line_addr;
      lreq_value.mask = '1;
      lreq_value.ctx = op.ctx;
      lreq_value.mshr = cmd.mshr;
    end
  end

  // The queue registers its input, so the request needs no register of its
  // own here. Valid is raised only with the room bits of the request's home
  // link and answer classes set, and the crossbar then takes it.
  assign lreq_room = lreq_has_room(xbar_slice_lreq_room, cfg, lreq_value);
  assign slice_xbar_lreq_valid = step && need_lreq;
  assign slice_xbar_lreq = lreq_value;

  // Counter increment with the write, in the cycle the dirty state is
  // cleared. The scope engine registers it.
  always_comb begin
    inc_value.acct = lreq_value.acct;
    inc_value.from_pass = cmd.from_pass;
    inc_value.from_inv = cmd.from_inv;
  end

  assign slice_scope_inc_valid = first_step && (cmd.writeback || cmd.write_through);
  assign slice_scope_inc = inc_value;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flush_done_q <= 1'b0;
    end else begin
      flush_done_q <= first_step && cmd.flush_done;
    end
  end

  assign tag_scan_flush_done_valid = flush_done_q;

  // Response, into the commit lane's response queue
  assign rsp_load = first_step && (cmd.respond || (cmd.partial_check && covered));
  assign commit_rsp_valid = rsp_load;

  always_comb begin
    commit_rsp = '0;
    commit_rsp.requester = op.requester;
    commit_rsp.status = cmd.status;
    commit_rsp.data = cmd.respond_data ? bank_read_data : '0;
  end

  // Atomic ALU handoff: the old 64-bit word around the operand
  assign atomic_issue_valid = first_step && cmd.atomic_perform && !partial_retry;

  always_comb begin
    atomic_issue = '0;
    atomic_issue.set = set;
    atomic_issue.way = cmd.way;
    atomic_issue.old_dirty = cmd.old_dirty;
    atomic_issue.old_word = bank_read_data[64*int'(op.atom.offset[LINE_OFFSET_W-1:3])+:64];
    atomic_issue.atom = op.atom;
  end

endmodule
