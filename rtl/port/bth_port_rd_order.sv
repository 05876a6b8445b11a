// Read response order. Each active ARID holds a list of its slots in issue
// order, linked through a RAM, and the R engine takes the head slot of any ID
// whose response is in, so a hit never waits behind another ID's miss. A
// taken slot is read from the response buffer one beat per cycle through a
// select stage and a read stage; a response that arrives for an idle R channel
// goes straight to the R register for its first beat.
module bth_port_rd_order
  import bth_pkg::*;
  import bth_port_pkg::*;
#(
    parameter int unsigned IDS = 16
) (
    input  logic                              clk,
    input  logic                              rst_n,
    // ID lookup for the next read line
    input  logic        [  AXI_ID_W-1:0]      port_rd_lookup_id,
    output logic                              rd_port_lookup_ok,
    // Issued read line
    input  logic                              port_rd_issue_valid,
    input  logic        [    SLOT_W-1:0]      port_rd_issue_slot,
    input  rd_visit_t                         port_rd_issue_visit,
    input  logic                              port_rd_issue_done,
    // Slot state and responses
    input  logic        [     SLOTS-1:0][1:0] slots_state,
    input  logic                              port_rd_rsp_valid,
    input  logic        [    SLOT_W-1:0]      port_rd_rsp_slot,
    input  slot_state_e                       port_rd_rsp_state,
    input  line_data_t                        port_rd_rsp_data,
    // Response buffer read port
    output logic                              rd_buffer_read_valid,
    output logic        [    SLOT_W-1:0]      rd_buffer_read_slot,
    input  line_data_t                        buffer_rd_read_data,
    // Atomic old values
    input  logic                              wr_rd_atom_valid,
    input  atom_job_t                         wr_rd_atom,
    output logic                              rd_wr_atom_ready,
    output logic                              rd_wr_atom_sent,
    // Slot release
    output logic                              rd_slots_free_valid,
    output logic        [    SLOT_W-1:0]      rd_slots_free_slot,
    // R channel
    output logic                              bth_gpu_rvalid,
    output logic        [  AXI_ID_W-1:0]      bth_gpu_rid,
    output logic        [AXI_DATA_W-1:0]      bth_gpu_rdata,
    output logic        [AXI_RESP_W-1:0]      bth_gpu_rresp,
    output logic                              bth_gpu_rlast,
    input  logic                              gpu_bth_rready
);

  localparam int unsigned ID_INDEX_W = $clog2(IDS);
  localparam int unsigned REQUESTERS = IDS + 1;
  localparam int unsigned ATOM_REQUESTER = IDS;

  // Read stage contents
  typedef enum logic [1:0] {
    READ_FIRST = 2'd0,  // first beat, visit record from its RAM
    READ_NEXT  = 2'd1,  // later beat or atomic, fields held here
    READ_META  = 2'd2   // visit record only, first beat already bypassed
  } read_kind_e;

  typedef enum logic [2:0] {
    SELECT_NONE   = 3'd0,
    SELECT_NEXT   = 3'd1,
    SELECT_TAKE   = 3'd2,
    SELECT_ATOM   = 3'd3,
    SELECT_BYPASS = 3'd4
  } select_e;

  // Beats of the visit in progress
  typedef struct packed {
    logic [SLOT_W-1:0]        slot;
    logic [AXI_ID_W-1:0]      id;
    logic [LINE_BEATS_W-1:0]  remaining;
    logic [LINE_OFFSET_W-1:0] offset;
    logic [AXI_SIZE_W-1:0]    size;
    logic [2:0]               wrap_log;
    logic                     last;
  } visit_state_t;

  // ID table
  logic         [       IDS-1:0] table_occupied_q;
  logic         [  AXI_ID_W-1:0] table_id_q          [IDS];
  logic         [    SLOT_W-1:0] table_head_q        [IDS];
  logic         [    SLOT_W-1:0] table_tail_q        [IDS];
  logic         [       IDS-1:0] table_head_done_q;
  logic         [       IDS-1:0] table_head_half_q;
  logic         [       IDS-1:0] table_head_single_q;
  logic         [       IDS-1:0] table_head_last_q;
  logic                          burst_id_valid_q;
  logic         [ID_INDEX_W-1:0] burst_id_q;

  logic         [       IDS-1:0] lookup_match;
  logic         [       IDS-1:0] lookup_free;
  logic         [ID_INDEX_W-1:0] lookup_match_index;
  logic         [ID_INDEX_W-1:0] lookup_free_index;
  logic                          lookup_free_found;
  logic         [ID_INDEX_W-1:0] issue_id_index;
  logic                          issue_half;
  logic                          issue_single;

  // Advancing head, read from the link RAM in the previous cycle
  logic                          advance_valid_q;
  logic         [ID_INDEX_W-1:0] advance_id_q;
  rd_link_t                      link_read_data;
  logic                          advance_next_done;

  logic         [       IDS-1:0] head_advancing;
  logic         [    SLOT_W-1:0] head_slot           [IDS];
  logic         [       IDS-1:0] head_last;
  logic         [       IDS-1:0] head_ready;

  // Select
  logic         [REQUESTERS-1:0] arbiter_request;
  logic         [REQUESTERS-1:0] arbiter_grant;
  logic                          arbiter_advance;
  logic         [ID_INDEX_W-1:0] grant_index;
  logic         [       IDS-1:0] bypass_match;
  logic         [ID_INDEX_W-1:0] bypass_index;
  select_e                       select;
  logic                          take_valid;
  logic         [ID_INDEX_W-1:0] take_id_index;
  logic         [    SLOT_W-1:0] take_slot;
  logic                          take_is_tail;
  logic                          take_link_read;

  // Read stage
  logic                          read_valid_q;
  read_kind_e                    read_kind_q;
  logic         [    SLOT_W-1:0] read_slot_q;
  logic         [  AXI_ID_W-1:0] read_id_q;
  logic                          read_half_q;
  logic                          read_atom_q;
  logic                          r_atom_q;
  logic                          read_rlast_q;
  logic                          read_slot_last_q;
  rd_visit_t                     meta_read_data;
  logic                          read_beat;
  logic                          read_moves;
  logic                          read_stall;
  logic                          select_free;
  logic                          beat_half;
  logic                          beat_rlast;
  logic                          beat_slot_last;
  slot_state_e                   beat_state;
  logic         [AXI_DATA_W-1:0] beat_data;

  visit_state_t                  visit_q;
  visit_state_t                  visit;
  logic                          visit_more;

  // R register
  logic                          r_free;
  logic                          r_load;
  logic                          r_valid_q;
  logic         [  AXI_ID_W-1:0] r_id_q;
  logic         [AXI_DATA_W-1:0] r_data_q;
  logic         [AXI_RESP_W-1:0] r_resp_q;
  logic                          r_last_q;
  logic         [  AXI_ID_W-1:0] r_load_id;
  logic         [AXI_DATA_W-1:0] r_load_data;
  logic         [AXI_RESP_W-1:0] r_load_resp;
  logic                          r_load_last;

  // RAM ports
  logic                          link_write_valid;
  logic         [    SLOT_W-1:0] link_write_slot;
  rd_link_t                      link_write_data;
  logic                          meta_read_valid;
  logic         [    SLOT_W-1:0] meta_read_slot;

  // ---------------------------------------------------------------------------
  // ID lookup
  // ---------------------------------------------------------------------------
  for (genvar index = 0; index < IDS; index++) begin : g_lookup
    assign lookup_match[index] = table_occupied_q[index] && table_id_q[index] == port_rd_lookup_id;
    assign lookup_free[index] = !table_occupied_q[index]
        && !(burst_id_valid_q && burst_id_q == ID_INDEX_W'(index));
  end

  always_comb begin
    lookup_match_index = '0;
    for (int index = 0; index < IDS; index++) begin
      if (lookup_match[index]) begin
        lookup_match_index = ID_INDEX_W'(index);
      end
    end
  end

  bth_ffs #(
      .N(IDS)
  ) u_free_first (
      .vector(lookup_free),
      .index (lookup_free_index),
      .found (lookup_free_found)
  );

  assign rd_port_lookup_ok = burst_id_valid_q || lookup_match != '0 || lookup_free_found;

  always_comb begin
    if (burst_id_valid_q) begin
      issue_id_index = burst_id_q;
    end else if (lookup_match != '0) begin
      issue_id_index = lookup_match_index;
    end else begin
      issue_id_index = lookup_free_index;
    end
  end

  assign issue_half   = port_rd_issue_visit.offset[LINE_OFFSET_W-1];
  assign issue_single = port_rd_issue_visit.beats_minus_one == '0;

  // A burst keeps the entry of its first line until its last line is issued
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      burst_id_valid_q <= 1'b0;
      burst_id_q       <= '0;
    end else if (port_rd_issue_valid) begin
      burst_id_valid_q <= !port_rd_issue_visit.last;
      burst_id_q       <= issue_id_index;
    end
  end

  // ---------------------------------------------------------------------------
  // List heads
  // ---------------------------------------------------------------------------
  assign advance_next_done = slot_state_e'(slots_state[link_read_data.next]) != SLOT_PENDING;

  for (genvar index = 0; index < IDS; index++) begin : g_head
    assign head_advancing[index] = advance_valid_q && advance_id_q == ID_INDEX_W'(index);
    assign head_slot[index] = head_advancing[index] ? link_read_data.next : table_head_q[index];
    assign head_last[index] = head_advancing[index] ? link_read_data.next_last
        : table_head_last_q[index];
    assign head_ready[index] = table_occupied_q[index]
        && (head_advancing[index] ? advance_next_done : table_head_done_q[index]);
    assign bypass_match[index] = table_occupied_q[index] && !head_advancing[index]
        && !table_head_done_q[index] && port_rd_rsp_valid
        && port_rd_rsp_slot == table_head_q[index];
  end

  // ---------------------------------------------------------------------------
  // Read stage
  // ---------------------------------------------------------------------------
  assign r_free = !r_valid_q || gpu_bth_rready;
  assign read_beat = read_valid_q && read_kind_q != READ_META;
  assign read_moves = read_valid_q && (!read_beat || r_free);
  assign read_stall = read_valid_q && !read_moves;
  assign select_free = !read_valid_q || read_moves;

  always_comb begin
    if (read_kind_q == READ_FIRST) begin
      beat_half = meta_read_data.offset[LINE_OFFSET_W-1];
      beat_slot_last = meta_read_data.beats_minus_one == '0;
      beat_rlast = meta_read_data.last && beat_slot_last;
    end else begin
      beat_half = read_half_q;
      beat_slot_last = read_slot_last_q;
      beat_rlast = read_rlast_q;
    end
  end

  assign beat_state = slot_state_e'(slots_state[read_slot_q]);
  assign beat_data = beat_half ? buffer_rd_read_data[LINE_W-1:AXI_DATA_W]
      : buffer_rd_read_data[AXI_DATA_W-1:0];

  // Visit in progress, taken from the record when the first beat leaves
  always_comb begin
    if (read_valid_q && read_kind_q != READ_NEXT) begin
      visit.slot = read_slot_q;
      visit.id = read_id_q;
      visit.remaining = meta_read_data.beats_minus_one;
      visit.offset = beat_step(meta_read_data.offset, meta_read_data.size, meta_read_data.wrap_log);
      visit.size = meta_read_data.size;
      visit.wrap_log = meta_read_data.wrap_log;
      visit.last = meta_read_data.last;
    end else begin
      visit = visit_q;
    end
  end

  assign visit_more = visit.remaining != '0;

  // ---------------------------------------------------------------------------
  // Select
  // ---------------------------------------------------------------------------
  assign arbiter_request = {wr_rd_atom_valid, head_ready};

  bth_rr_arb #(
      .N(REQUESTERS)
  ) u_arbiter (
      .clk    (clk),
      .rst_n  (rst_n),
      .request(arbiter_request),
      .advance(arbiter_advance),
      .grant  (arbiter_grant)
  );

  always_comb begin
    grant_index = '0;
    for (int index = 0; index < IDS; index++) begin
      if (arbiter_grant[index]) begin
        grant_index = ID_INDEX_W'(index);
      end
    end
  end

  always_comb begin
    bypass_index = '0;
    for (int index = 0; index < IDS; index++) begin
      if (bypass_match[index]) begin
        bypass_index = ID_INDEX_W'(index);
      end
    end
  end

  // A visit with beats left goes first, then a ready list head or an atomic,
  // and only an idle R path takes a response straight from the crossbar
  always_comb begin
    select = SELECT_NONE;
    if (select_free) begin
      if (visit_more) begin
        select = SELECT_NEXT;
      end else if (arbiter_grant[ATOM_REQUESTER]) begin
        select = SELECT_ATOM;
      end else if (arbiter_grant != '0) begin
        select = SELECT_TAKE;
      end else if (!read_valid_q && r_free && bypass_match != '0) begin
        select = SELECT_BYPASS;
      end
    end
  end

  assign arbiter_advance = select == SELECT_ATOM
      || (select == SELECT_TAKE && head_last[grant_index]);
  assign rd_wr_atom_ready = select == SELECT_ATOM;

  assign take_valid = select == SELECT_TAKE || select == SELECT_BYPASS;
  assign take_id_index = (select == SELECT_BYPASS) ? bypass_index : grant_index;
  assign take_slot = head_slot[take_id_index];
  assign take_is_tail = take_slot == table_tail_q[take_id_index];
  assign take_link_read = take_valid && !take_is_tail;

  // ---------------------------------------------------------------------------
  // ID table
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      advance_valid_q <= 1'b0;
      advance_id_q    <= '0;
    end else begin
      advance_valid_q <= take_link_read;
      advance_id_q    <= take_id_index;
    end
  end

  for (genvar index = 0; index < IDS; index++) begin : g_table
    logic taken;
    logic emptied;
    logic appended;
    logic append_to_empty;
    logic written_back;
    logic rsp_at_head;

    assign taken = take_valid && take_id_index == ID_INDEX_W'(index);
    assign emptied = taken && take_is_tail;
    assign appended = port_rd_issue_valid && issue_id_index == ID_INDEX_W'(index);
    assign append_to_empty = appended && (!table_occupied_q[index] || emptied);
    assign written_back = head_advancing[index] && !taken;
    assign rsp_at_head = port_rd_rsp_valid && port_rd_rsp_slot == head_slot[index];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        table_occupied_q[index] <= 1'b0;
      end else if (appended || emptied) begin
        table_occupied_q[index] <= appended;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        table_id_q[index] <= '0;
      end else if (append_to_empty) begin
        table_id_q[index] <= port_rd_lookup_id;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        table_tail_q[index] <= '0;
      end else if (appended) begin
        table_tail_q[index] <= port_rd_issue_slot;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        table_head_q[index]        <= '0;
        table_head_half_q[index]   <= 1'b0;
        table_head_single_q[index] <= 1'b0;
        table_head_last_q[index]   <= 1'b0;
      end else if (append_to_empty) begin
        table_head_q[index]        <= port_rd_issue_slot;
        table_head_half_q[index]   <= issue_half;
        table_head_single_q[index] <= issue_single;
        table_head_last_q[index]   <= port_rd_issue_visit.last;
      end else if (written_back) begin
        table_head_q[index]        <= link_read_data.next;
        table_head_half_q[index]   <= link_read_data.next_half;
        table_head_single_q[index] <= link_read_data.next_single;
        table_head_last_q[index]   <= link_read_data.next_last;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        table_head_done_q[index] <= 1'b0;
      end else if (append_to_empty) begin
        table_head_done_q[index] <= port_rd_issue_done;
      end else if (written_back) begin
        table_head_done_q[index] <= advance_next_done || rsp_at_head;
      end else if (rsp_at_head) begin
        table_head_done_q[index] <= 1'b1;
      end
    end
  end

  // Links
  always_comb begin
    link_write_valid = 1'b0;
    link_write_slot = table_tail_q[issue_id_index];
    link_write_data.next = port_rd_issue_slot;
    link_write_data.next_half = issue_half;
    link_write_data.next_single = issue_single;
    link_write_data.next_last = port_rd_issue_visit.last;
    if (port_rd_issue_valid && table_occupied_q[issue_id_index]
        && !(take_valid && take_id_index == issue_id_index && take_is_tail)) begin
      link_write_valid = 1'b1;
    end
  end

  bth_ram_1r1w #(
      .DEPTH        (SLOTS),
      .WIDTH        ($bits(rd_link_t)),
      .FLOP_MAX_BITS(0)
  ) u_link_ram (
      .clk          (clk),
      .read_enable  (take_link_read),
      .read_address (take_slot),
      .read_data    (link_read_data),
      .write_enable (link_write_valid),
      .write_address(link_write_slot),
      .write_data   (link_write_data),
      .write_mask   ({$bits(rd_link_t) {1'b1}})
  );

  // Visit records
  always_comb begin
    meta_read_valid = 1'b0;
    meta_read_slot  = take_slot;
    if (read_stall) begin
      meta_read_valid = read_kind_q == READ_FIRST;
      meta_read_slot  = read_slot_q;
    end else if (select == SELECT_TAKE) begin
      meta_read_valid = 1'b1;
    end else if (select == SELECT_BYPASS) begin
      meta_read_valid = !table_head_single_q[bypass_index];
    end
  end

  bth_ram_1r1w #(
      .DEPTH        (SLOTS),
      .WIDTH        ($bits(rd_visit_t)),
      .FLOP_MAX_BITS(0)
  ) u_meta_ram (
      .clk          (clk),
      .read_enable  (meta_read_valid),
      .read_address (meta_read_slot),
      .read_data    (meta_read_data),
      .write_enable (port_rd_issue_valid),
      .write_address(port_rd_issue_slot),
      .write_data   (port_rd_issue_visit),
      .write_mask   ({$bits(rd_visit_t) {1'b1}})
  );

  // Response buffer read. A stalled read stage reads its slot again, because
  // the buffer output holds only for the cycle after a read.
  always_comb begin
    rd_buffer_read_valid = 1'b1;
    case (select)
      SELECT_NEXT: rd_buffer_read_slot = visit.slot;
      SELECT_TAKE: rd_buffer_read_slot = take_slot;
      SELECT_ATOM: rd_buffer_read_slot = wr_rd_atom.slot;
      default: begin
        rd_buffer_read_slot  = read_slot_q;
        rd_buffer_read_valid = read_stall;
      end
    endcase
  end

  // ---------------------------------------------------------------------------
  // Read stage and visit registers
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_valid_q <= 1'b0;
    end else if (select_free) begin
      read_valid_q <= select == SELECT_NEXT || select == SELECT_TAKE || select == SELECT_ATOM
          || (select == SELECT_BYPASS && !table_head_single_q[bypass_index]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_kind_q      <= READ_FIRST;
      read_slot_q      <= '0;
      read_id_q        <= '0;
      read_half_q      <= 1'b0;
      read_rlast_q     <= 1'b0;
      read_slot_last_q <= 1'b0;
    end else if (select_free) begin
      case (select)
        SELECT_NEXT: begin
          read_kind_q      <= READ_NEXT;
          read_slot_q      <= visit.slot;
          read_id_q        <= visit.id;
          read_half_q      <= visit.offset[LINE_OFFSET_W-1];
          read_rlast_q     <= visit.last && visit.remaining == LINE_BEATS_W'(1);
          read_slot_last_q <= visit.remaining == LINE_BEATS_W'(1);
        end
        SELECT_ATOM: begin
          read_kind_q      <= READ_NEXT;
          read_slot_q      <= wr_rd_atom.slot;
          read_id_q        <= wr_rd_atom.id;
          read_half_q      <= wr_rd_atom.half;
          read_rlast_q     <= 1'b1;
          read_slot_last_q <= 1'b1;
        end
        SELECT_TAKE: begin
          read_kind_q <= READ_FIRST;
          read_slot_q <= take_slot;
          read_id_q   <= table_id_q[take_id_index];
        end
        SELECT_BYPASS: begin
          read_kind_q <= READ_META;
          read_slot_q <= take_slot;
          read_id_q   <= table_id_q[take_id_index];
        end
        default: ;
      endcase
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      visit_q <= '0;
    end else if (select_free) begin
      visit_q <= visit;
      if (select == SELECT_NEXT) begin
        visit_q.remaining <= visit.remaining - LINE_BEATS_W'(1);
        visit_q.offset    <= beat_step(visit.offset, visit.size, visit.wrap_log);
      end else begin
        visit_q.remaining <= '0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // R register
  // ---------------------------------------------------------------------------
  always_comb begin
    r_load = 1'b0;
    r_load_id = read_id_q;
    r_load_data = beat_data;
    r_load_resp = slot_resp(beat_state);
    r_load_last = beat_rlast;
    if (read_beat && r_free) begin
      r_load = 1'b1;
    end else if (select == SELECT_BYPASS) begin
      r_load = 1'b1;
      r_load_id = table_id_q[bypass_index];
      r_load_data = table_head_half_q[bypass_index] ? port_rd_rsp_data[LINE_W-1:AXI_DATA_W]
          : port_rd_rsp_data[AXI_DATA_W-1:0];
      r_load_resp = slot_resp(port_rd_rsp_state);
      r_load_last = table_head_last_q[bypass_index] && table_head_single_q[bypass_index];
    end
    // Data of an error beat reads as zero
    if (r_load_resp != AXI_RESP_OKAY) begin
      r_load_data = '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r_valid_q <= 1'b0;
    end else if (r_load || gpu_bth_rready) begin
      r_valid_q <= r_load;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r_id_q   <= '0;
      r_resp_q <= '0;
      r_last_q <= 1'b0;
      r_atom_q <= 1'b0;
    end else if (r_load) begin
      r_id_q   <= r_load_id;
      r_resp_q <= r_load_resp;
      r_last_q <= r_load_last;
      r_atom_q <= read_beat && read_atom_q;
    end
  end

  // The write side holds an atomic's B until its R beat is taken
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_atom_q <= 1'b0;
    end else if (select_free) begin
      read_atom_q <= select == SELECT_ATOM;
    end
  end

  assign rd_wr_atom_sent = r_valid_q && r_atom_q && gpu_bth_rready;

  always_ff @(posedge clk) begin
    if (r_load) begin
      r_data_q <= r_load_data;
    end
  end

  assign bth_gpu_rvalid = r_valid_q;
  assign bth_gpu_rid = r_id_q;
  assign bth_gpu_rdata = r_data_q;
  assign bth_gpu_rresp = r_resp_q;
  assign bth_gpu_rlast = r_last_q;

  // Slot release after the last beat of the slot has left the read stage
  always_comb begin
    rd_slots_free_valid = 1'b0;
    rd_slots_free_slot  = read_slot_q;
    if (read_beat && r_free && beat_slot_last) begin
      rd_slots_free_valid = 1'b1;
    end else if (select == SELECT_BYPASS && table_head_single_q[bypass_index]) begin
      rd_slots_free_valid = 1'b1;
      rd_slots_free_slot  = take_slot;
    end
  end

endmodule
