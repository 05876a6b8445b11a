// Write response order. Each active AWID holds a list of its slots in issue
// order, linked through a RAM, and a walker retires one answered head slot
// per cycle, folding its response into the worst of its burst. The last line
// of a burst sends B. An atomic also hands its slot to the R engine, which
// returns the old value and releases the slot.
module bth_port_wr_order
  import bth_pkg::*;
  import bth_port_pkg::*;
#(
    parameter int unsigned IDS = 16
) (
    input  logic                            clk,
    input  logic                            rst_n,
    // ID lookup for the next write line
    input  logic      [  AXI_ID_W-1:0]      port_wr_lookup_id,
    output logic                            wr_port_lookup_ok,
    // Issued write line
    input  logic                            port_wr_issue_valid,
    input  logic      [    SLOT_W-1:0]      port_wr_issue_slot,
    input  logic                            port_wr_issue_last,
    input  logic                            port_wr_issue_atomic,
    input  logic                            port_wr_issue_half,
    input  logic                            port_wr_issue_done,
    // Slot state and responses
    input  logic      [     SLOTS-1:0][1:0] slots_state,
    input  logic                            port_wr_rsp_valid,
    input  logic      [    SLOT_W-1:0]      port_wr_rsp_slot,
    // Atomic old values
    output logic                            wr_rd_atom_valid,
    output atom_job_t                       wr_rd_atom,
    input  logic                            rd_wr_atom_ready,
    input  logic                            rd_wr_atom_sent,
    // Slot release
    output logic                            wr_slots_free_valid,
    output logic      [    SLOT_W-1:0]      wr_slots_free_slot,
    // B channel
    output logic                            bth_gpu_bvalid,
    output logic      [  AXI_ID_W-1:0]      bth_gpu_bid,
    output logic      [AXI_RESP_W-1:0]      bth_gpu_bresp,
    input  logic                            gpu_bth_bready
);

  localparam int unsigned ID_INDEX_W = $clog2(IDS);
  localparam int unsigned ATOM_DEPTH = 2;
  localparam int unsigned ATOM_PENDING_W = 3;

  // ID table
  logic     [                 IDS-1:0] table_occupied_q;
  logic     [            AXI_ID_W-1:0] table_id_q          [IDS];
  logic     [              SLOT_W-1:0] table_head_q        [IDS];
  logic     [              SLOT_W-1:0] table_tail_q        [IDS];
  logic     [                 IDS-1:0] table_head_done_q;
  logic     [                 IDS-1:0] table_head_last_q;
  logic     [                 IDS-1:0] table_head_atomic_q;
  logic     [                 IDS-1:0] table_head_half_q;
  logic     [          AXI_RESP_W-1:0] table_worst_q       [IDS];
  logic                                burst_id_valid_q;
  logic     [          ID_INDEX_W-1:0] burst_id_q;

  logic     [                 IDS-1:0] lookup_match;
  logic     [                 IDS-1:0] lookup_free;
  logic     [          ID_INDEX_W-1:0] lookup_match_index;
  logic     [          ID_INDEX_W-1:0] lookup_free_index;
  logic                                lookup_free_found;
  logic     [          ID_INDEX_W-1:0] issue_id_index;

  // Advancing head
  logic                                advance_valid_q;
  logic     [          ID_INDEX_W-1:0] advance_id_q;
  wr_link_t                            link_read_data;
  logic                                advance_next_done;
  logic     [                 IDS-1:0] head_advancing;
  logic     [              SLOT_W-1:0] head_slot           [IDS];
  logic     [                 IDS-1:0] head_last;
  logic     [                 IDS-1:0] head_atomic;
  logic     [                 IDS-1:0] head_half;
  logic     [                 IDS-1:0] head_ready;

  // Walker
  logic                                b_free;
  logic                                atom_push_ready;
  logic     [                 IDS-1:0] arbiter_grant;
  logic                                take_valid;
  logic     [          ID_INDEX_W-1:0] take_id_index;
  logic     [              SLOT_W-1:0] take_slot;
  logic                                take_is_tail;
  logic                                take_link_read;
  logic     [          AXI_RESP_W-1:0] take_resp;
  logic                                take_last;
  logic                                take_atomic;
  logic     [      ATOM_PENDING_W-1:0] atom_r_pending_q;
  logic                                b_atomic_q;
  logic                                b_hold;
  logic                                b_taken;

  logic                                b_valid_q;
  logic     [            AXI_ID_W-1:0] b_id_q;
  logic     [          AXI_RESP_W-1:0] b_resp_q;

  logic                                link_write_valid;
  wr_link_t                            link_write_data;
  logic     [$clog2(ATOM_DEPTH+1)-1:0] atom_count;
  logic                                atom_full;
  logic                                atom_empty;

  // ---------------------------------------------------------------------------
  // ID lookup
  // ---------------------------------------------------------------------------
  for (genvar index = 0; index < IDS; index++) begin : g_lookup
    assign lookup_match[index] = table_occupied_q[index] && table_id_q[index] == port_wr_lookup_id;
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

  assign wr_port_lookup_ok = burst_id_valid_q || lookup_match != '0 || lookup_free_found;

  always_comb begin
    if (burst_id_valid_q) begin
      issue_id_index = burst_id_q;
    end else if (lookup_match != '0) begin
      issue_id_index = lookup_match_index;
    end else begin
      issue_id_index = lookup_free_index;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      burst_id_valid_q <= 1'b0;
      burst_id_q       <= '0;
    end else if (port_wr_issue_valid) begin
      burst_id_valid_q <= !port_wr_issue_last;
      burst_id_q       <= issue_id_index;
    end
  end

  // ---------------------------------------------------------------------------
  // List heads
  // ---------------------------------------------------------------------------
  assign b_free = !b_valid_q || b_taken;
  assign advance_next_done = slot_state_e'(slots_state[link_read_data.next]) != SLOT_PENDING;

  // A head that ends its burst waits for the B register, and an atomic for
  // room in the old-value queue
  for (genvar index = 0; index < IDS; index++) begin : g_head
    assign head_advancing[index] = advance_valid_q && advance_id_q == ID_INDEX_W'(index);
    assign head_slot[index] = head_advancing[index] ? link_read_data.next : table_head_q[index];
    assign head_last[index] = head_advancing[index] ? link_read_data.next_last
        : table_head_last_q[index];
    assign head_atomic[index] = head_advancing[index] ? link_read_data.next_atomic
        : table_head_atomic_q[index];
    assign head_half[index] = head_advancing[index] ? link_read_data.next_half
        : table_head_half_q[index];
    assign head_ready[index] = table_occupied_q[index]
        && (head_advancing[index] ? advance_next_done : table_head_done_q[index])
        && (!head_last[index] || b_free) && (!head_atomic[index] || atom_push_ready);
  end

  // ---------------------------------------------------------------------------
  // Walker
  // ---------------------------------------------------------------------------
  bth_rr_arb #(
      .N(IDS)
  ) u_arbiter (
      .clk    (clk),
      .rst_n  (rst_n),
      .request(head_ready),
      .advance(take_valid),
      .grant  (arbiter_grant)
  );

  always_comb begin
    take_id_index = '0;
    for (int index = 0; index < IDS; index++) begin
      if (arbiter_grant[index]) begin
        take_id_index = ID_INDEX_W'(index);
      end
    end
  end

  assign take_valid = arbiter_grant != '0;
  assign take_slot = head_slot[take_id_index];
  assign take_is_tail = take_slot == table_tail_q[take_id_index];
  assign take_link_read = take_valid && !take_is_tail;
  assign take_last = head_last[take_id_index];
  assign take_atomic = head_atomic[take_id_index];

  // Worst response of the burst so far: DECERR above SLVERR above OKAY
  always_comb begin
    logic [AXI_RESP_W-1:0] slot_response;
    slot_response = slot_resp(slot_state_e'(slots_state[take_slot]));
    take_resp = (slot_response > table_worst_q[take_id_index]) ? slot_response
        : table_worst_q[take_id_index];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      advance_valid_q <= 1'b0;
      advance_id_q    <= '0;
    end else begin
      advance_valid_q <= take_link_read;
      advance_id_q    <= take_id_index;
    end
  end

  // ---------------------------------------------------------------------------
  // ID table
  // ---------------------------------------------------------------------------
  for (genvar index = 0; index < IDS; index++) begin : g_table
    logic taken;
    logic emptied;
    logic appended;
    logic append_to_empty;
    logic written_back;
    logic rsp_at_head;

    assign taken = take_valid && take_id_index == ID_INDEX_W'(index);
    assign emptied = taken && take_is_tail;
    assign appended = port_wr_issue_valid && issue_id_index == ID_INDEX_W'(index);
    assign append_to_empty = appended && (!table_occupied_q[index] || emptied);
    assign written_back = head_advancing[index] && !taken;
    assign rsp_at_head = port_wr_rsp_valid && port_wr_rsp_slot == head_slot[index];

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
        table_id_q[index] <= port_wr_lookup_id;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        table_tail_q[index] <= '0;
      end else if (appended) begin
        table_tail_q[index] <= port_wr_issue_slot;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        table_head_q[index]        <= '0;
        table_head_last_q[index]   <= 1'b0;
        table_head_atomic_q[index] <= 1'b0;
        table_head_half_q[index]   <= 1'b0;
      end else if (append_to_empty) begin
        table_head_q[index]        <= port_wr_issue_slot;
        table_head_last_q[index]   <= port_wr_issue_last;
        table_head_atomic_q[index] <= port_wr_issue_atomic;
        table_head_half_q[index]   <= port_wr_issue_half;
      end else if (written_back) begin
        table_head_q[index]        <= link_read_data.next;
        table_head_last_q[index]   <= link_read_data.next_last;
        table_head_atomic_q[index] <= link_read_data.next_atomic;
        table_head_half_q[index]   <= link_read_data.next_half;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        table_head_done_q[index] <= 1'b0;
      end else if (append_to_empty) begin
        table_head_done_q[index] <= port_wr_issue_done;
      end else if (written_back) begin
        table_head_done_q[index] <= advance_next_done || rsp_at_head;
      end else if (rsp_at_head) begin
        table_head_done_q[index] <= 1'b1;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        table_worst_q[index] <= AXI_RESP_OKAY;
      end else if (taken) begin
        table_worst_q[index] <= take_last ? AXI_RESP_OKAY : take_resp;
      end
    end
  end

  // Links
  assign link_write_valid = port_wr_issue_valid && table_occupied_q[issue_id_index]
      && !(take_valid && take_id_index == issue_id_index && take_is_tail);
  assign link_write_data.next = port_wr_issue_slot;
  assign link_write_data.next_last = port_wr_issue_last;
  assign link_write_data.next_atomic = port_wr_issue_atomic;
  assign link_write_data.next_half = port_wr_issue_half;

  bth_ram_1r1w #(
      .DEPTH        (SLOTS),
      .WIDTH        ($bits(wr_link_t)),
      .FLOP_MAX_BITS(0)
  ) u_link_ram (
      .clk          (clk),
      .read_enable  (take_link_read),
      .read_address (take_slot),
      .read_data    (link_read_data),
      .write_enable (link_write_valid),
      .write_address(table_tail_q[issue_id_index]),
      .write_data   (link_write_data),
      .write_mask   ({$bits(wr_link_t) {1'b1}})
  );

  // ---------------------------------------------------------------------------
  // B register, old-value queue and slot release
  // ---------------------------------------------------------------------------
  // An atomic's B waits until its R beat has been taken. B registers and R
  // beats of atomics both follow the order of the old-value queue, so the B
  // held here belongs to the last atomic whose R is outstanding.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      atom_r_pending_q <= '0;
    end else if ((take_valid && take_atomic) != rd_wr_atom_sent) begin
      atom_r_pending_q <= rd_wr_atom_sent ? atom_r_pending_q - ATOM_PENDING_W'(1)
          : atom_r_pending_q + ATOM_PENDING_W'(1);
    end
  end

  assign b_hold  = b_atomic_q && atom_r_pending_q != '0;
  assign b_taken = b_valid_q && !b_hold && gpu_bth_bready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      b_valid_q <= 1'b0;
    end else if ((take_valid && take_last) || b_taken) begin
      b_valid_q <= take_valid && take_last;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      b_id_q     <= '0;
      b_resp_q   <= AXI_RESP_OKAY;
      b_atomic_q <= 1'b0;
    end else if (take_valid && take_last) begin
      b_id_q     <= table_id_q[take_id_index];
      b_resp_q   <= take_resp;
      b_atomic_q <= take_atomic;
    end
  end

  assign bth_gpu_bvalid = b_valid_q && !b_hold;
  assign bth_gpu_bid = b_id_q;
  assign bth_gpu_bresp = b_resp_q;

  bth_fifo #(
      .WIDTH($bits(atom_job_t)),
      .DEPTH(ATOM_DEPTH)
  ) u_atom_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(take_valid && take_atomic),
      .push_ready(atom_push_ready),
      .push_data ({take_slot, table_id_q[take_id_index], head_half[take_id_index]}),
      .pop_valid (wr_rd_atom_valid),
      .pop_ready (rd_wr_atom_ready),
      .pop_data  (wr_rd_atom),
      .count     (atom_count),
      .full      (atom_full),
      .empty     (atom_empty)
  );

  assign wr_slots_free_valid = take_valid && !take_atomic;
  assign wr_slots_free_slot  = take_slot;

  logic unused_atom;
  assign unused_atom = ^{atom_count, atom_full, atom_empty};

endmodule
