// Fill engine of one slice. It takes one fill at a time, reads the MSHR's
// payload row, writes the fill into the data array under the keep mask (a
// plain write when no byte is kept, a read-merge-write otherwise) and then
// serves the waiting list from the array, one waiter per cycle, without any
// tag-lookup slot. It never waits on the tag pipeline, which may itself wait
// on the link.
module bth_slice_mshr_fill
  import bth_pkg::*;
  import bth_slice_pkg::*;
(
    input  logic                                 clk,
    input  logic                                 rst_n,
    input  logic                                 init_done,
    // Fills from the crossbar
    input  logic                                 xbar_slice_fill_valid,
    input  link_slice_rsp_t                      xbar_slice_fill,
    output logic                                 slice_xbar_fill_ready,
    // MSHR state of the fill at the head
    output mshr_id_t                             fill_index,
    input  set_t                                 fill_set,
    input  way_t                                 fill_way,
    input  logic                                 fill_sys,
    input  logic                                 fill_framed,
    input  logic            [WAITER_COUNT_W-1:0] fill_count,
    output logic                                 payload_read_enable,
    output mshr_id_t                             payload_read_index,
    input  mshr_row_t                            payload_read_data,
    // Payload writes of the commit stage
    input  logic                                 snoop_append_valid,
    input  mshr_id_t                             snoop_append_index,
    input  logic            [WAITER_COUNT_W-1:0] snoop_append_slot,
    input  waiter_t                              snoop_append_waiter,
    input  logic                                 snoop_gather_valid,
    input  mshr_id_t                             snoop_gather_index,
    input  byte_mask_t                           snoop_gather_mask,
    // MSHR updates
    output logic                                 filled_valid,
    output mshr_id_t                             filled_index,
    output logic                                 release_valid,
    output mshr_id_t                             release_index,
    output gen_t                                 release_gen,
    output logic                                 release_failed,
    // Data-array access of the issue step
    output logic                                 fill_bank_want,
    output bank_t                                fill_bank,
    output bank_row_t                            fill_bank_row,
    output logic                                 fill_bank_access,
    output logic                                 fill_bank_write,
    output line_data_t                           fill_bank_write_data,
    input  logic                                 fill_bank_grant,
    // Data-array access of the result step
    output logic                                 result_bank_reserve,
    output bank_t                                result_bank,
    output bank_row_t                            result_bank_row,
    output logic                                 result_bank_read,
    output logic                                 result_bank_write,
    output line_data_t                           result_bank_write_data,
    input  line_data_t                           result_bank_read_data,
    // Tag write for poison and errors
    output logic                                 fill_tag_request,
    output tag_write_t                           fill_tag_write,
    input  logic                                 fill_tag_grant,
    // Responses
    output logic                                 fill_rsp_valid,
    output slice_port_rsp_t                      fill_rsp,
    input  logic                                 fill_rsp_room
);

  typedef enum logic [1:0] {
    RESULT_REPLAY = 2'd0,
    RESULT_MERGE_WRITE = 2'd1,
    RESULT_MERGE = 2'd2
  } result_kind_e;

  // Issue step
  logic                                 issue_valid_q;
  logic                                 issue_first_q;
  mshr_id_t                             issue_mshr_q;
  cmpl_status_e                         issue_status_q;
  line_data_t                           issue_data_q;
  set_t                                 issue_set_q;
  way_t                                 issue_way_q;
  logic                                 issue_sys_q;
  logic                                 issue_framed_q;
  logic            [WAITER_COUNT_W-1:0] issue_count_q;
  byte_mask_t                           issue_keep_q;
  waiter_t         [       WAITERS-1:0] issue_waiter_q;
  logic            [       WAITERS-1:0] issue_todo_q;
  line_addr_t                           issue_line_q;
  gen_t                                 issue_gen_q;
  logic                                 issue_data_done_q;
  logic                                 issue_tag_due_q;

  // Result step
  logic                                 result_valid_q;
  logic                                 result_respond_q;
  result_kind_e                         result_kind_q;
  requester_t                           result_requester_q;
  rsp_status_e                          result_status_q;
  bank_t                                result_bank_q;
  bank_row_t                            result_row_q;

  logic                                 accept;
  byte_mask_t                           keep;
  waiter_t         [       WAITERS-1:0] waiters;
  logic            [       WAITERS-1:0] todo;
  logic            [       WAITERS-1:0] data_todo;
  logic            [       WAITERS-1:0] served;
  logic            [       WAITERS-1:0] append_bits;
  line_addr_t                           line_addr;
  gen_t                                 line_gen;
  logic                                 append_here;
  logic                                 append_accept;
  logic                                 gather_here;
  logic                                 status_ok;
  logic                                 status_poison;
  logic                                 rsp_free;
  logic                                 result_complete;
  logic                                 result_free_next;
  logic                                 direct_rsp_ok;
  logic                                 keep_zero;

  // Actions of this cycle
  logic                                 act_data_direct;
  logic                                 act_data_read;
  logic                                 act_data_error;
  logic                                 act_data_rsp;
  logic                                 act_serve_read;
  logic                                 act_serve_error;
  logic                                 tag_clear;
  logic                                 act_tag;
  tag_write_t                           tag_body;
  logic                                 data_done;
  logic                                 release_now;
  logic                                 finish;
  logic            [       WAITERS-1:0] serve_bits;
  logic                                 serve_found;
  requester_t                           serve_requester;
  logic                                 result_load;
  result_kind_e                         result_load_kind;
  requester_t                           result_load_requester;
  rsp_status_e                          result_load_status;
  logic                                 rsp_load;
  slice_port_rsp_t                      rsp_load_value;
  line_data_t                           merged_data;

  // Acceptance. Ready stays low through reset and the init walk, which owns
  // the tag port that a failed fill writes.
  assign fill_index = xbar_slice_fill.mshr;
  assign slice_xbar_fill_ready = init_done && (!issue_valid_q || finish);
  assign accept = xbar_slice_fill_valid && slice_xbar_fill_ready;
  assign payload_read_enable = accept;
  assign payload_read_index = xbar_slice_fill.mshr;

  // The crossbar has routed the fill by its slice field already
  logic unused_slice;
  assign unused_slice  = ^xbar_slice_fill.slice;

  // Working copy of the payload, with the commit stage's writes to this MSHR
  assign append_here   = snoop_append_valid && snoop_append_index == issue_mshr_q;
  assign gather_here   = snoop_gather_valid && snoop_gather_index == issue_mshr_q;

  // Slot of an appended waiter as a one-hot vector, empty past the last slot
  assign append_bits   = WAITERS'(1) << snoop_append_slot;
  assign append_accept = snoop_append_valid && snoop_append_index == xbar_slice_fill.mshr;

  always_comb begin
    mshr_row_t row;
    row = payload_read_data;
    if (issue_first_q) begin
      keep = row.keep | issue_keep_q;
      line_addr = row.line_addr;
      line_gen = row.gen;
      for (int slot = 0; slot < WAITERS; slot++) begin
        waiters[slot] = (WAITER_COUNT_W'(slot) < issue_count_q) ? waiter_t'(row.waiters[slot])
            : issue_waiter_q[slot];
      end
    end else begin
      keep = issue_keep_q;
      line_addr = issue_line_q;
      line_gen = issue_gen_q;
      waiters = issue_waiter_q;
    end

    todo = issue_todo_q;
    for (int slot = 0; slot < WAITERS; slot++) begin
      if (append_here && append_bits[slot]) begin
        todo[slot] = 1'b1;
        waiters[slot] = snoop_append_waiter;
      end
    end
  end

  assign data_todo = todo;
  assign keep_zero = keep == '0;
  assign status_ok = issue_status_q == CMPL_OK;
  assign status_poison = issue_status_q == CMPL_POISON;

  // Next waiter: the lowest slot still to serve
  assign serve_found = data_todo != '0;
  assign serve_bits = data_todo & ~(data_todo - WAITERS'(1));

  always_comb begin
    serve_requester = '0;
    for (int slot = 0; slot < WAITERS; slot++) begin
      if (serve_bits[slot]) begin
        serve_requester = serve_requester | waiters[slot].requester;
      end
    end
  end

  // Result step and response queue room
  assign rsp_free = fill_rsp_room;
  assign result_complete = result_valid_q && rsp_free;
  assign result_free_next = !result_valid_q || result_complete;
  assign direct_rsp_ok = rsp_free && !result_valid_q;

  // Issue step: the data operation, with the tag write of a poisoned or
  // failed fill in the same cycle or before it, then one waiter per cycle. A
  // failed fill takes the bank without using it, so that it is ordered against
  // lookups of the frame like a data write, and it answers its first waiter in
  // that cycle, so a stream of refusals leaves at one per cycle. The tag write
  // is due from a flop of its own, because it steers the tag port.
  assign act_tag = issue_tag_due_q && fill_tag_grant;
  assign tag_clear = !issue_tag_due_q || fill_tag_grant;

  always_comb begin
    fill_bank_want = 1'b0;
    fill_bank_access = 1'b0;
    fill_bank_write = 1'b0;
    tag_body = '0;
    tag_body.set = issue_set_q;
    tag_body.way_enable = way_bit(issue_way_q);
    if (status_poison) begin
      tag_body.entry.poison = 1'b1;
      tag_body.field_mask   = FIELD_POISON;
    end else begin
      tag_body.field_mask = FIELD_FULL_VALID;
    end

    if (issue_valid_q && !issue_data_done_q && tag_clear) begin
      if (!issue_sys_q && (status_ok || status_poison)) begin
        fill_bank_want   = result_free_next;
        fill_bank_access = 1'b1;
        fill_bank_write  = keep_zero;
      end else if (!issue_sys_q) begin
        fill_bank_want = 1'b1;
      end else if (status_ok && issue_framed_q) begin
        fill_bank_want   = result_free_next;
        fill_bank_access = 1'b1;
      end
    end else if (issue_valid_q && issue_data_done_q && serve_found && status_ok) begin
      fill_bank_want   = result_free_next;
      fill_bank_access = 1'b1;
    end
  end

  assign fill_tag_request = issue_tag_due_q;
  assign fill_bank = set_bank(issue_set_q);
  assign fill_bank_row = frame_row(issue_set_q, issue_way_q);
  assign fill_bank_write_data = issue_data_q;

  always_comb begin
    act_data_direct = 1'b0;
    act_data_read = 1'b0;
    act_data_error = 1'b0;
    act_data_rsp = 1'b0;
    act_serve_read = 1'b0;
    act_serve_error = 1'b0;

    if (issue_valid_q && !issue_data_done_q && tag_clear) begin
      if (!issue_sys_q && (status_ok || status_poison)) begin
        act_data_direct = keep_zero && fill_bank_grant;
        act_data_read = !keep_zero && fill_bank_grant;
        act_data_rsp = act_data_direct && direct_rsp_ok && data_todo[0];
      end else if (!issue_sys_q) begin
        act_data_error  = fill_bank_grant;
        act_serve_error = fill_bank_grant && serve_found && direct_rsp_ok;
      end else if (status_ok && issue_framed_q) begin
        act_data_read = fill_bank_grant;
      end else begin
        act_data_rsp = direct_rsp_ok;
      end
    end else if (issue_valid_q && issue_data_done_q && serve_found) begin
      act_serve_read  = status_ok && fill_bank_grant;
      act_serve_error = !status_ok && direct_rsp_ok;
    end
  end

  // Waiters taken this cycle
  always_comb begin
    served = '0;
    if (act_data_read || act_data_rsp) begin
      served[0] = 1'b1;
    end
    if (act_serve_read || act_serve_error) begin
      served = served | serve_bits;
    end
  end

  always_comb begin
    fill_tag_write = tag_body;
    fill_tag_write.enable = issue_tag_due_q;
  end

  assign data_done = issue_data_done_q || act_data_direct || act_data_read || act_data_error
      || (issue_sys_q && act_data_rsp);

  // Release once every waiter is out of the result step
  assign release_now = issue_valid_q && data_done
      && ((data_todo & ~served) == '0) && !result_load && (!result_valid_q || result_complete);
  assign finish = release_now;

  assign release_valid = release_now;
  assign release_index = issue_mshr_q;
  assign release_gen = line_gen;
  assign release_failed = !status_ok;

  // Result step loads
  always_comb begin
    result_load = 1'b0;
    result_load_kind = RESULT_REPLAY;
    result_load_requester = waiters[0].requester;
    result_load_status = status_ok ? RSP_OK : RSP_SLVERR;
    if (act_data_read) begin
      result_load = 1'b1;
      result_load_kind = issue_sys_q ? RESULT_MERGE : RESULT_MERGE_WRITE;
    end else if (act_serve_read) begin
      result_load = 1'b1;
      result_load_requester = serve_requester;
    end
  end

  // Data written or error recorded: the frame stops being pending
  always_comb begin
    filled_valid = (!issue_sys_q && (act_data_direct || act_data_error))
        || (result_complete && result_kind_q == RESULT_MERGE_WRITE);
    filled_index = issue_mshr_q;
  end

  // Result step: the bank data arrives; a held step reads its bank again
  assign merged_data = merge_bytes(issue_data_q, result_bank_read_data, keep);
  assign result_bank_reserve = result_valid_q
      && (result_kind_q == RESULT_MERGE_WRITE || !result_complete);
  assign result_bank = result_bank_q;
  assign result_bank_row = result_row_q;
  assign result_bank_read = result_valid_q && !result_complete;
  assign result_bank_write = result_complete && result_kind_q == RESULT_MERGE_WRITE;
  assign result_bank_write_data = merged_data;

  // Responses, into the fill lane's response queue
  always_comb begin
    rsp_load = 1'b0;
    rsp_load_value = '0;
    if (result_complete) begin
      rsp_load = result_respond_q;
      rsp_load_value.requester = result_requester_q;
      rsp_load_value.status = result_status_q;
      rsp_load_value.data = (result_kind_q == RESULT_REPLAY) ? result_bank_read_data : merged_data;
    end else if (act_data_rsp) begin
      rsp_load = 1'b1;
      rsp_load_value.requester = waiters[0].requester;
      rsp_load_value.status = status_ok ? RSP_OK : RSP_SLVERR;
      rsp_load_value.data = issue_data_q;
    end else if (act_serve_error) begin
      rsp_load = 1'b1;
      rsp_load_value.requester = serve_requester;
      rsp_load_value.status = RSP_SLVERR;
    end
  end

  // Issue step state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_valid_q     <= 1'b0;
      issue_first_q     <= 1'b0;
      issue_mshr_q      <= '0;
      issue_status_q    <= CMPL_OK;
      issue_set_q       <= '0;
      issue_way_q       <= '0;
      issue_sys_q       <= 1'b0;
      issue_framed_q    <= 1'b0;
      issue_count_q     <= '0;
      issue_todo_q      <= '0;
      issue_data_done_q <= 1'b0;
      issue_tag_due_q   <= 1'b0;
    end else if (accept) begin
      issue_valid_q     <= 1'b1;
      issue_first_q     <= 1'b1;
      issue_mshr_q      <= xbar_slice_fill.mshr;
      issue_status_q    <= xbar_slice_fill.status;
      issue_set_q       <= fill_set;
      issue_way_q       <= fill_way;
      issue_sys_q       <= fill_sys;
      issue_framed_q    <= fill_framed;
      issue_count_q     <= fill_count;
      issue_todo_q      <= WAITERS'((1 << fill_count) - 1) | (append_accept ? append_bits : '0);
      issue_data_done_q <= 1'b0;
      issue_tag_due_q   <= !fill_sys && xbar_slice_fill.status != CMPL_OK;
    end else if (issue_valid_q) begin
      issue_valid_q     <= !finish;
      issue_first_q     <= 1'b0;
      issue_todo_q      <= todo & ~served;
      issue_data_done_q <= data_done;
      issue_tag_due_q   <= issue_tag_due_q && !act_tag;
    end
  end

  // Issue step payload
  always_ff @(posedge clk) begin
    if (accept) begin
      issue_data_q <= xbar_slice_fill.data;
      issue_keep_q <= (snoop_gather_valid && snoop_gather_index == xbar_slice_fill.mshr)
          ? snoop_gather_mask : '0;
      for (int slot = 0; slot < WAITERS; slot++) begin
        if (append_accept && append_bits[slot]) begin
          issue_waiter_q[slot] <= snoop_append_waiter;
        end
      end
    end else if (issue_valid_q) begin
      issue_keep_q   <= keep | (gather_here ? snoop_gather_mask : '0);
      issue_waiter_q <= waiters;
      issue_line_q   <= line_addr;
      issue_gen_q    <= line_gen;
    end
  end

  // Result step state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      result_valid_q <= 1'b0;
    end else if (result_load) begin
      result_valid_q <= 1'b1;
    end else if (result_complete) begin
      result_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (result_load) begin
      result_kind_q      <= result_load_kind;
      result_respond_q   <= act_serve_read || data_todo[0];
      result_requester_q <= result_load_requester;
      result_status_q    <= result_load_status;
      result_bank_q      <= set_bank(issue_set_q);
      result_row_q       <= frame_row(issue_set_q, issue_way_q);
    end
  end

  assign fill_rsp_valid = rsp_load;
  assign fill_rsp = rsp_load_value;

endmodule
