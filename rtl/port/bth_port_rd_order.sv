// Read response engine. The order table offers an answered head of any ARID,
// picked round robin, and the answered successor of a line just taken, so a
// hit never waits behind another ID's miss and one ID's lines can follow each
// other without a gap. A taken slot is read from the response buffer one
// beat per cycle through a select stage and a read stage. A response that
// arrives for a head while the R path is idle goes straight to the R register
// for its first beat, and its ID and RLAST follow from the record RAM in the
// next cycle.
module bth_port_rd_order
  import bth_pkg::*;
  import bth_port_pkg::*;
(
    input  logic                              clk,
    input  logic                              rst_n,
    // Issued read line
    input  logic                              port_rd_issue_valid,
    input  logic        [  AXI_ID_W-1:0]      port_rd_issue_id,
    input  logic        [    SLOT_W-1:0]      port_rd_issue_slot,
    input  rd_visit_t                         port_rd_issue_visit,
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
    input  logic                              gpu_bth_rready,
    // Order table ready after reset
    output logic                              rd_port_init_done
);

  // Read stage contents
  typedef enum logic [1:0] {
    READ_FIRST = 2'd0,  // first beat, record from its RAM
    READ_NEXT  = 2'd1,  // later beat or atomic, fields held here
    READ_META  = 2'd2   // record only, first beat already bypassed
  } read_kind_e;

  typedef enum logic [2:0] {
    SELECT_NONE      = 3'd0,
    SELECT_NEXT      = 3'd1,
    SELECT_TAKE      = 3'd2,
    SELECT_ATOM      = 3'd3,
    SELECT_BYPASS    = 3'd4,
    SELECT_SUCCESSOR = 3'd5
  } select_e;

  // Record of a slot, written at issue
  typedef struct packed {
    logic [AXI_ID_W-1:0] id;
    rd_visit_t           visit;
  } rd_record_t;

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

  // Order and heads
  logic         [     SLOTS-1:0] heads;
  logic                          pick_valid;
  logic         [    SLOT_W-1:0] pick_slot;
  logic                          successor_valid;
  logic         [    SLOT_W-1:0] successor_slot;
  logic                          advance_valid;
  logic         [    SLOT_W-1:0] advance_slot;
  logic         [     SLOTS-1:0] slot_done;
  logic                          line_valid;
  logic         [     SLOTS-1:0] first_half_q;
  logic                          atom_turn_q;
  logic                          bypass_ok;

  // Select
  select_e                       select;
  logic                          select_line;
  logic                          select_successor;
  logic                          select_pick;
  logic                          select_atom;
  logic                          take_valid;
  logic         [    SLOT_W-1:0] take_slot;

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
  rd_record_t                    record_read_data;
  logic                          record_slot_last;
  logic                          read_beat;
  logic                          read_moves;
  logic                          read_stall;
  logic                          select_free;
  logic         [  AXI_ID_W-1:0] beat_id;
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
  logic                          r_bypass_q;
  logic                          r_valid_q;
  logic         [  AXI_ID_W-1:0] r_id_q;
  logic         [AXI_DATA_W-1:0] r_data_q;
  logic         [AXI_RESP_W-1:0] r_resp_q;
  logic                          r_last_q;
  logic         [  AXI_ID_W-1:0] r_load_id;
  logic         [AXI_DATA_W-1:0] r_load_data;
  logic         [AXI_RESP_W-1:0] r_load_resp;
  logic                          r_load_last;
  logic                          r_beat_okay;
  logic                          r_bypass_okay;
  logic                          r_bypass_high;

  // Record RAM port
  logic                          record_read_valid;
  logic         [    SLOT_W-1:0] record_read_slot;

  // ---------------------------------------------------------------------------
  // Order
  // ---------------------------------------------------------------------------
  bth_port_order u_order (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .port_order_issue_valid    (port_rd_issue_valid),
      .port_order_issue_id       (port_rd_issue_id),
      .port_order_issue_slot     (port_rd_issue_slot),
      .port_order_issue_hold     (1'b0),
      .port_order_done           (slot_done),
      .port_order_take_pick      (select_pick),
      .port_order_take_successor (select_successor),
      .port_order_take_head      (r_bypass_q),
      .port_order_head_slot      (read_slot_q),
      .order_port_heads          (heads),
      .order_port_pick_valid     (pick_valid),
      .order_port_pick_slot      (pick_slot),
      .order_port_successor_valid(successor_valid),
      .order_port_successor_slot (successor_slot),
      .order_port_advance_valid  (advance_valid),
      .order_port_advance_slot   (advance_slot),
      .order_port_init_done      (rd_port_init_done)
  );

  // Half of the first beat, for a response that bypasses the buffer
  for (genvar slot = 0; slot < SLOTS; slot++) begin : g_slot
    assign slot_done[slot] = slot_state_e'(slots_state[slot]) != SLOT_PENDING;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        first_half_q[slot] <= 1'b0;
      end else if (port_rd_issue_valid && port_rd_issue_slot == SLOT_W'(slot)) begin
        first_half_q[slot] <= port_rd_issue_visit.offset[LINE_OFFSET_W-1];
      end
    end
  end

  // A bypassed head is taken from the order table one cycle late, from the
  // read stage, to keep the crossbar's response off the table's update. No
  // other line is taken in that cycle.
  assign line_valid = (pick_valid || successor_valid) && !r_bypass_q;
  assign bypass_ok  = port_rd_rsp_valid && heads[port_rd_rsp_slot];

  // Atomic old values and lines take turns
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      atom_turn_q <= 1'b0;
    end else if (select == SELECT_ATOM || select == SELECT_TAKE || select == SELECT_SUCCESSOR) begin
      atom_turn_q <= select != SELECT_ATOM;
    end
  end

  // ---------------------------------------------------------------------------
  // Read stage
  // ---------------------------------------------------------------------------
  assign r_free = !r_valid_q || gpu_bth_rready;
  assign read_beat = read_valid_q && read_kind_q != READ_META;
  assign read_moves = read_valid_q && (!read_beat || r_free);
  assign read_stall = read_valid_q && !read_moves;
  assign select_free = !read_valid_q || read_moves;
  assign record_slot_last = record_read_data.visit.beats_minus_one == '0;

  always_comb begin
    if (read_kind_q == READ_FIRST) begin
      beat_id = record_read_data.id;
      beat_half = record_read_data.visit.offset[LINE_OFFSET_W-1];
      beat_slot_last = record_slot_last;
      beat_rlast = record_read_data.visit.last && record_slot_last;
    end else begin
      beat_id = read_id_q;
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
      visit.id = record_read_data.id;
      visit.remaining = record_read_data.visit.beats_minus_one;
      visit.offset = beat_step(record_read_data.visit.offset, record_read_data.visit.size,
                               record_read_data.visit.wrap_log);
      visit.size = record_read_data.visit.size;
      visit.wrap_log = record_read_data.visit.wrap_log;
      visit.last = record_read_data.visit.last;
    end else begin
      visit = visit_q;
    end
  end

  assign visit_more = visit.remaining != '0;

  // ---------------------------------------------------------------------------
  // Select
  // ---------------------------------------------------------------------------
  // A visit with beats left goes first, then a ready head or an atomic, and
  // only an idle R path takes a response straight from the crossbar. The
  // order table's pick goes before the successor, and both are formed apart
  // from the bypass, because the successor and the crossbar's response arrive
  // late in the cycle.
  assign select_line = select_free && !visit_more && !r_bypass_q
      && !(wr_rd_atom_valid && atom_turn_q);
  assign select_pick = select_line && pick_valid;
  assign select_successor = select_line && !pick_valid && successor_valid;
  assign select_atom = select_free && !visit_more && wr_rd_atom_valid
      && (atom_turn_q || !line_valid);

  always_comb begin
    select = SELECT_NONE;
    if (select_free) begin
      if (visit_more) begin
        select = SELECT_NEXT;
      end else if (select_atom) begin
        select = SELECT_ATOM;
      end else if (select_successor) begin
        select = SELECT_SUCCESSOR;
      end else if (select_pick) begin
        select = SELECT_TAKE;
      end else if (!read_valid_q && r_free && bypass_ok) begin
        select = SELECT_BYPASS;
      end
    end
  end

  assign rd_wr_atom_ready = select_atom;
  assign take_valid = select == SELECT_TAKE || select == SELECT_SUCCESSOR
      || select == SELECT_BYPASS;

  always_comb begin
    case (select)
      SELECT_SUCCESSOR: take_slot = successor_slot;
      SELECT_BYPASS:    take_slot = port_rd_rsp_slot;
      default:          take_slot = pick_slot;
    endcase
  end

  // Records
  always_comb begin
    record_read_valid = take_valid;
    record_read_slot  = take_slot;
    if (read_stall) begin
      record_read_valid = read_kind_q == READ_FIRST;
      record_read_slot  = read_slot_q;
    end
  end

  bth_ram_1r1w #(
      .DEPTH        (SLOTS),
      .WIDTH        ($bits(rd_record_t)),
      .FLOP_MAX_BITS(0)
  ) u_record_ram (
      .clk          (clk),
      .read_enable  (record_read_valid),
      .read_address (record_read_slot),
      .read_data    (record_read_data),
      .write_enable (port_rd_issue_valid),
      .write_address(port_rd_issue_slot),
      .write_data   ({port_rd_issue_id, port_rd_issue_visit}),
      .write_mask   ({$bits(rd_record_t) {1'b1}})
  );

  // Response buffer read. A stalled read stage reads its slot again, because
  // the buffer output holds only for the cycle after a read.
  // The address is formed without the bypass, which reads nothing.
  always_comb begin
    rd_buffer_read_valid = 1'b1;
    rd_buffer_read_slot  = read_slot_q;
    if (select_free && visit_more) begin
      rd_buffer_read_slot = visit.slot;
    end else if (select_atom) begin
      rd_buffer_read_slot = wr_rd_atom.slot;
    end else if (select_successor) begin
      rd_buffer_read_slot = successor_slot;
    end else if (select_pick) begin
      rd_buffer_read_slot = pick_slot;
    end else begin
      rd_buffer_read_valid = read_stall;
    end
  end

  // ---------------------------------------------------------------------------
  // Read stage and visit registers
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_valid_q <= 1'b0;
    end else if (select_free) begin
      read_valid_q <= select != SELECT_NONE;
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
        SELECT_TAKE, SELECT_SUCCESSOR: begin
          read_kind_q <= READ_FIRST;
          read_slot_q <= take_slot;
        end
        SELECT_BYPASS: begin
          read_kind_q <= READ_META;
          read_slot_q <= take_slot;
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
    r_load_id = beat_id;
    r_load_resp = slot_resp(beat_state);
    r_load_last = beat_rlast;
    if (read_beat && r_free) begin
      r_load = 1'b1;
    end else if (select == SELECT_BYPASS) begin
      r_load = 1'b1;
      r_load_resp = slot_resp(port_rd_rsp_state);
    end
  end

  // R data. The data register loads whenever the R register is free, the read
  // stage's beat if there is one and the crossbar's response otherwise, and
  // r_valid_q decides whether it is shown. The bypass decision arrives late
  // from the crossbar, so it is kept off the data mux and its enable.
  // Data of an error beat reads as zero.
  assign r_beat_okay   = slot_resp(beat_state) == AXI_RESP_OKAY;
  assign r_bypass_okay = slot_resp(port_rd_rsp_state) == AXI_RESP_OKAY;
  assign r_bypass_high = first_half_q[port_rd_rsp_slot];

  always_comb begin
    if (read_beat) begin
      r_load_data = r_beat_okay ? beat_data : '0;
    end else if (!r_bypass_okay) begin
      r_load_data = '0;
    end else if (r_bypass_high) begin
      r_load_data = port_rd_rsp_data[LINE_W-1:AXI_DATA_W];
    end else begin
      r_load_data = port_rd_rsp_data[AXI_DATA_W-1:0];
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
      r_bypass_q <= 1'b0;
    end else begin
      r_bypass_q <= select == SELECT_BYPASS;
    end
  end

  // A bypassed beat learns its ID and RLAST from the record RAM one cycle
  // after it is loaded, and they are held here from then on
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r_id_q   <= '0;
      r_last_q <= 1'b0;
    end else if (r_bypass_q) begin
      r_id_q   <= record_read_data.id;
      r_last_q <= record_read_data.visit.last && record_slot_last;
    end else if (r_load) begin
      r_id_q   <= r_load_id;
      r_last_q <= r_load_last;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r_resp_q <= '0;
    end else if (r_load) begin
      r_resp_q <= r_load_resp;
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

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r_atom_q <= 1'b0;
    end else if (r_load) begin
      r_atom_q <= read_beat && read_atom_q;
    end
  end

  assign rd_wr_atom_sent = r_valid_q && r_atom_q && gpu_bth_rready;

  always_ff @(posedge clk) begin
    if (r_free) begin
      r_data_q <= r_load_data;
    end
  end

  assign bth_gpu_rvalid = r_valid_q;
  assign bth_gpu_rid = r_bypass_q ? record_read_data.id : r_id_q;
  assign bth_gpu_rdata = r_data_q;
  assign bth_gpu_rresp = r_resp_q;
  assign bth_gpu_rlast = r_bypass_q ? record_read_data.visit.last && record_slot_last : r_last_q;

  // Slot release once its last beat has left the read stage, or with the
  // record of a one-beat bypass
  always_comb begin
    rd_slots_free_valid = 1'b0;
    rd_slots_free_slot  = read_slot_q;
    if (read_beat && r_free && beat_slot_last) begin
      rd_slots_free_valid = 1'b1;
    end else if (read_valid_q && read_kind_q == READ_META && record_slot_last) begin
      rd_slots_free_valid = 1'b1;
    end
  end

  logic unused_advance;
  assign unused_advance = ^{advance_valid, advance_slot};

endmodule
