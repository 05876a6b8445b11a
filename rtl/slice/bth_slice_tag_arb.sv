// Arbitration stage of the tag pipeline: one operation per cycle from the
// flush operations of a pass, the scrub, the range walk, the retry queue and
// the ports. While a pass runs the flushes come first but the ports keep one
// slot in four; the scrub takes one slot in sixteen while due and goes ahead
// of the ports, with the same port share, while urgent. Store data goes to
// the staging RAM when the request is accepted.
module bth_slice_tag_arb
  import bth_pkg::*;
  import bth_slice_pkg::*;
(
    input  logic                                clk,
    input  logic                                rst_n,
    input  logic                                init_done,
    input  scope_slice_t                        scope_slice_ctl,
    input  gen_t                                gen,
    // Port requests
    input  logic                                xbar_slice_req_valid,
    input  port_slice_req_t                     xbar_slice_req,
    output logic                                slice_xbar_req_ready,
    output logic                                stage_write_enable,
    output stage_slot_t                         stage_write_slot,
    output line_data_t                          stage_write_data,
    input  logic                                stage_release,
    // Flush operations
    input  logic                                scan_tag_flush_valid,
    input  flush_op_t                           scan_tag_flush,
    input  logic                                scan_tag_flush_replaced,
    output logic                                tag_scan_flush_ready,
    // Range walk
    input  logic                                inv_issue_valid,
    input  inv_check_t                          inv_issue,
    output logic                                inv_issue_ready,
    // Retry queue head
    input  logic                                retry_pop_valid,
    input  retry_entry_t                        retry_pop_data,
    input  retry_wait_t                         retry_pop_wait,
    output logic                                retry_pop_ready,
    output logic                                retry_rotate,
    input  logic                                retry_push_busy,
    input  logic                                retry_push_room,
    input  logic            [RETRY_COUNT_W-1:0] retry_count,
    input  logic                                mshr_free_found,
    // Pipeline
    output logic                                arb_pipe_valid,
    output slice_op_t                           arb_pipe_op,
    output logic                                arb_pipe_flush_replaced,
    output logic                                arb_pipe_mshr_reserved,
    input  logic                                pipe_arb_ready,
    input  logic            [              1:0] pipe_loads_inflight,
    // Scrub pass
    input  logic                                scrub_wrap,
    output logic                                stat_scrub_wrap,
    output gen_t                                stat_scrub_gen
);

  localparam int unsigned STAGE_COUNT_W = STAGE_SLOT_W + 1;
  localparam int unsigned SCRUB_PERIOD = 16;
  localparam int unsigned PORT_SHARE = 4;
  localparam int unsigned RETRY_PATIENCE = 3;

  typedef enum logic [1:0] {
    SIDE_PORT  = 2'd0,
    SIDE_RETRY = 2'd1,
    SIDE_INV   = 2'd2
  } side_e;

  logic        [              1:0] skid_count_q;
  slice_op_t                       skid_op_q;
  slice_op_t                       skid_next_q;
  stage_slot_t                     stage_write_slot_q;
  logic        [STAGE_COUNT_W-1:0] stage_count_q;
  set_t                            scrub_set_q;
  logic        [              3:0] scrub_slots_q;
  logic        [              1:0] port_wait_q;
  logic        [              1:0] retry_passed_q;
  gen_t                            scrub_pass_gen_q;
  gen_t                            scrub_wrap_gen_q;
  logic                            stat_scrub_wrap_q;
  gen_t                            stat_scrub_gen_q;

  logic                            accept;
  logic                            accept_stage;
  slice_op_t                       incoming_op;
  atom_args_t                      incoming_atom;
  slice_op_t                       port_op;
  logic                            port_present;
  logic                            port_is_load;
  logic                            retry_room;
  logic                            port_request;
  logic                            retry_request;
  logic                            retry_for_mshr;
  logic                            retry_yield;
  logic                            retry_starved;
  logic                            scrub_due;
  logic                            scrub_force;
  logic        [              3:0] scrub_last;
  logic                            port_force;
  logic        [              2:0] side_request;
  logic        [              2:0] side_grant;
  logic                            side_advance;
  logic                            grant_flush;
  logic                            grant_scrub;
  logic                            grant_port;
  logic                            grant_retry;
  logic                            grant_inv;
  logic                            grant_any;
  slice_op_t                       flush_op;
  slice_op_t                       scrub_op;
  slice_op_t                       inv_op;
  slice_op_t                       retry_op;

  // Port request decode
  always_comb begin
    logic sys;
    sys = xbar_slice_req.scope == SCOPE_SYS;
    incoming_op = '0;
    case (xbar_slice_req.op)
      REQ_LOAD:  incoming_op.kind = sys ? OP_SYS_LOAD : OP_LOAD;
      REQ_STORE: incoming_op.kind = sys ? OP_SYS_STORE : OP_STORE;
      default:   incoming_op.kind = sys ? OP_SYS_ATOMIC : OP_ATOMIC;
    endcase
    incoming_op.ctx = xbar_slice_req.ctx;
    incoming_op.line_addr = xbar_slice_req.line_addr;
    incoming_op.mask = xbar_slice_req.mask;
    incoming_op.requester = xbar_slice_req.requester;
    incoming_op.stage_slot = stage_write_slot_q;
    incoming_op.atom = incoming_atom;
  end

  // Atomic operands from the addressed 64-bit word and the one above it. A
  // retried atomic carries them, so atomics never hold a staging slot.
  always_comb begin
    logic [LINE_OFFSET_W-4:0] word;
    logic [LINE_OFFSET_W-4:0] high_index;
    logic [63:0] low_word;
    logic [63:0] high_word;
    word = xbar_slice_req.atom_offset[LINE_OFFSET_W-1:3];
    high_index = {word[LINE_OFFSET_W-4:1], 1'b1};
    low_word = xbar_slice_req.data[64*int'(word)+:64];
    high_word = xbar_slice_req.data[64*int'(high_index)+:64];
    incoming_atom = '0;
    incoming_atom.op = xbar_slice_req.atom_op;
    incoming_atom.wide = xbar_slice_req.atom_wide;
    incoming_atom.offset = xbar_slice_req.atom_offset;
    if (xbar_slice_req.atom_wide) begin
      incoming_atom.operand = low_word;
      incoming_atom.swap = high_word;
    end else begin
      incoming_atom.operand = {
        32'b0, xbar_slice_req.atom_offset[2] ? low_word[63:32] : low_word[31:0]
      };
      incoming_atom.swap = {32'b0, low_word[63:32]};
    end
  end

  // Acceptance: a registered ready, with two skid entries behind it. The
  // second keeps the crossbar moving while a retry or a bank wait holds the
  // first.
  assign slice_xbar_req_ready = init_done && skid_count_q != 2'd2
      && (stage_count_q < STAGE_COUNT_W'(STAGE_SLOTS));
  assign accept = xbar_slice_req_valid && slice_xbar_req_ready;
  assign accept_stage = accept && (xbar_slice_req.op == REQ_STORE);
  assign stage_write_enable = accept_stage;
  assign stage_write_slot = stage_write_slot_q;
  assign stage_write_data = xbar_slice_req.data;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_write_slot_q <= '0;
      stage_count_q      <= '0;
    end else begin
      if (accept_stage) begin
        stage_write_slot_q <= stage_write_slot_q + STAGE_SLOT_W'(1);
      end
      if (accept_stage && !stage_release) begin
        stage_count_q <= stage_count_q + STAGE_COUNT_W'(1);
      end else if (!accept_stage && stage_release) begin
        stage_count_q <= stage_count_q - STAGE_COUNT_W'(1);
      end
    end
  end

  assign port_present = skid_count_q != '0 || accept;
  assign port_op = (skid_count_q != '0) ? skid_op_q : incoming_op;
  assign port_is_load = port_op.kind == OP_LOAD || port_op.kind == OP_SYS_LOAD
      || port_op.kind == OP_ATOMIC || port_op.kind == OP_SYS_ATOMIC;

  // A new load or atomic needs room for itself in the retry queue beyond the
  // loads and atomics in flight, so that the commit stage never waits for it
  assign retry_room = (RETRY_COUNT_W + 1)'(retry_count) + (RETRY_COUNT_W + 1)'(pipe_loads_inflight)
      < (RETRY_COUNT_W + 1)'(RETRY_DEPTH);

  assign port_request = port_present && (!port_is_load || retry_room);
  // A retry waits at the head for an MSHR kept for it or spare, or for the
  // release of the MSHR it ran into
  assign retry_request = retry_pop_valid && (!retry_pop_data.wait_mshr || mshr_free_found)
      && (!retry_pop_wait.wait_release || retry_pop_wait.released);

  // Slot shares
  assign scrub_due = scope_slice_ctl.scrub_due || scope_slice_ctl.scrub_urgent;
  assign scrub_last = 4'(SCRUB_PERIOD - 1) >> scope_slice_ctl.scrub_share;
  assign scrub_force = scrub_due && scrub_slots_q == scrub_last;
  assign port_force = port_wait_q == 2'(PORT_SHARE - 1);

  // A retry that waited for a free MSHR yields to a port request, which
  // takes the freed MSHR just as well if it misses. Granting the retry
  // instead parks the port request in the skid and stops the crossbar for a
  // cycle. After RETRY_PATIENCE such cycles in a row the retry goes first,
  // so a stream of port hits cannot hold it forever. A starved retry does
  // not yield, because its MSHR is kept from the port requests.
  assign retry_for_mshr = retry_pop_data.wait_mshr;
  assign retry_starved = retry_for_mshr && retry_pop_wait.starved;
  assign retry_yield = retry_for_mshr && !retry_starved && port_request
      && retry_passed_q != 2'(RETRY_PATIENCE);

  always_comb begin
    side_request = '0;
    side_request[SIDE_PORT] = port_request;
    side_request[SIDE_RETRY] = retry_request && !retry_yield;
    side_request[SIDE_INV] = inv_issue_valid && !port_force;
  end

  // Priority
  always_comb begin
    grant_flush  = 1'b0;
    grant_scrub  = 1'b0;
    side_advance = 1'b0;
    if (pipe_arb_ready) begin
      if (scrub_force) begin
        grant_scrub = 1'b1;
      end else if (port_force && (port_request || retry_request)) begin
        side_advance = 1'b1;
      end else if (scan_tag_flush_valid) begin
        grant_flush = 1'b1;
      end else if (scope_slice_ctl.scrub_urgent) begin
        grant_scrub = 1'b1;
      end else if (side_request != '0) begin
        side_advance = 1'b1;
      end else if (scrub_due) begin
        grant_scrub = 1'b1;
      end
    end
  end

  bth_rr_arb #(
      .N(3)
  ) u_side_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .request(side_request),
      .advance(side_advance),
      .grant  (side_grant)
  );

  assign grant_port = side_advance && side_grant[SIDE_PORT];
  assign grant_retry = side_advance && side_grant[SIDE_RETRY];
  assign grant_inv = side_advance && side_grant[SIDE_INV];
  assign grant_any = grant_flush || grant_scrub || grant_port || grant_retry || grant_inv;

  assign tag_scan_flush_ready = grant_flush;
  assign inv_issue_ready = grant_inv;
  // A head that waits for the release of its MSHR goes to the back of the
  // queue, so that it never holds up a retry whose MSHR is already free. It
  // takes the push port only when the commit stage leaves it unused, and the
  // queue's spare slot gives it room also when every entry waits. A starved
  // head stays, so that the starved retries take the MSHRs kept for them in
  // queue order.
  assign retry_rotate = retry_pop_valid && !retry_request && !retry_starved && !retry_push_busy
      && retry_push_room;
  assign retry_pop_ready = grant_retry || retry_rotate;

  // Skid entries
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      skid_count_q <= '0;
    end else if (accept && !grant_port) begin
      skid_count_q <= skid_count_q + 2'd1;
    end else if (!accept && grant_port) begin
      skid_count_q <= skid_count_q - 2'd1;
    end
  end

  always_ff @(posedge clk) begin
    if (grant_port) begin
      skid_op_q <= (skid_count_q == 2'd2) ? skid_next_q : incoming_op;
    end else if (accept && skid_count_q == '0) begin
      skid_op_q <= incoming_op;
    end
    if (accept && skid_count_q == 2'd1 && !grant_port) begin
      skid_next_q <= incoming_op;
    end
  end

  // Share counters
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scrub_slots_q  <= '0;
      port_wait_q    <= '0;
      retry_passed_q <= '0;
    end else begin
      if (!retry_request || grant_retry) begin
        retry_passed_q <= '0;
      end else if (retry_yield && grant_port) begin
        retry_passed_q <= retry_passed_q + 2'd1;
      end
      if (!scrub_due || grant_scrub) begin
        scrub_slots_q <= '0;
      end else if (grant_any && scrub_slots_q != scrub_last) begin
        scrub_slots_q <= scrub_slots_q + 4'd1;
      end
      if (!(port_request || retry_request) || grant_port || grant_retry) begin
        port_wait_q <= '0;
      end else if ((grant_flush || grant_scrub) && !port_force) begin
        port_wait_q <= port_wait_q + 2'd1;
      end
    end
  end

  // Operations of the other sources
  always_comb begin
    flush_op = '0;
    flush_op.kind = OP_FLUSH;
    flush_op.line_addr = line_from_tag('0, scan_tag_flush.set);
    flush_op.way = scan_tag_flush.way;
    flush_op.pass_ctx = scan_tag_flush.pass_ctx;
    flush_op.pass_all = scan_tag_flush.pass_all;

    scrub_op = '0;
    scrub_op.kind = OP_SCRUB;
    scrub_op.line_addr = line_from_tag('0, scrub_set_q);
    scrub_op.scrub_last = scrub_set_q == SET_W'(SETS - 1);

    inv_op = '0;
    inv_op.kind = OP_INV;
    inv_op.line_addr = inv_issue.line_addr;
    inv_op.way = inv_issue.way;
    inv_op.inv_by_set = inv_issue.by_set;

    retry_op = '0;
    if (retry_pop_data.atomic) begin
      retry_op.kind = retry_pop_data.sys ? OP_SYS_ATOMIC : OP_ATOMIC;
    end else begin
      retry_op.kind = retry_pop_data.sys ? OP_SYS_LOAD : OP_LOAD;
    end
    retry_op.atom = retry_pop_data.atom;
    retry_op.fill_failed = retry_pop_data.atomic && retry_pop_wait.wait_release
        && retry_pop_wait.failed;
    retry_op.ctx = retry_pop_data.ctx;
    retry_op.line_addr = retry_pop_data.line_addr;
    retry_op.mask = retry_pop_data.mask;
    retry_op.requester = retry_pop_data.requester;
    retry_op.force_fetch = retry_pop_data.force_fetch;
  end

  assign arb_pipe_flush_replaced = grant_flush && scan_tag_flush_replaced;
  assign arb_pipe_mshr_reserved = grant_retry && retry_pop_data.wait_mshr;

  always_comb begin
    arb_pipe_valid = grant_any;
    if (grant_flush) begin
      arb_pipe_op = flush_op;
    end else if (grant_scrub) begin
      arb_pipe_op = scrub_op;
    end else if (grant_inv) begin
      arb_pipe_op = inv_op;
    end else if (grant_retry) begin
      arb_pipe_op = retry_op;
    end else begin
      arb_pipe_op = port_op;
    end
  end

  // Scrub pass: the generation at its first set is reported when it wraps
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scrub_set_q       <= '0;
      scrub_pass_gen_q  <= '0;
      scrub_wrap_gen_q  <= '0;
      stat_scrub_wrap_q <= 1'b0;
      stat_scrub_gen_q  <= '0;
    end else begin
      if (grant_scrub) begin
        scrub_set_q <= scrub_set_q + SET_W'(1);
        if (scrub_set_q == '0) begin
          scrub_pass_gen_q <= gen;
        end
        if (scrub_op.scrub_last) begin
          scrub_wrap_gen_q <= scrub_pass_gen_q;
        end
      end
      stat_scrub_wrap_q <= scrub_wrap;
      if (scrub_wrap) begin
        stat_scrub_gen_q <= scrub_wrap_gen_q;
      end
    end
  end

  logic unused_fields;
  assign unused_fields = ^{retry_pop_wait.release_index, retry_pop_wait.frees, retry_pop_wait.wait_mshr,
                           scope_slice_ctl.pass_start, scope_slice_ctl.pass_ctx,
                           scope_slice_ctl.pass_all, scope_slice_ctl.epoch,
                           scope_slice_ctl.epoch_shared, scope_slice_ctl.gen_bump};

  assign stat_scrub_wrap = stat_scrub_wrap_q;
  assign stat_scrub_gen = stat_scrub_gen_q;

endmodule
