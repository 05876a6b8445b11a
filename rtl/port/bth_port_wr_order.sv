// Write response walker. The order table offers an answered head of any AWID,
// picked round robin, and the successor of the line just taken, and one of
// them is retired per cycle. A
// retired line passes the worst response of its burst so far to the next line
// of the burst, which the table keeps back until it is linked, and the last
// line sends B. An atomic also hands its slot to the R engine, which returns
// the old value and releases the slot.
module bth_port_wr_order
  import bth_pkg::*;
  import bth_port_pkg::*;
(
    input  logic                            clk,
    input  logic                            rst_n,
    // Issued write line
    input  logic                            port_wr_issue_valid,
    input  logic      [  AXI_ID_W-1:0]      port_wr_issue_id,
    input  logic      [    SLOT_W-1:0]      port_wr_issue_slot,
    input  logic                            port_wr_issue_last,
    input  logic                            port_wr_issue_atomic,
    input  logic                            port_wr_issue_half,
    // Slot state
    input  logic      [     SLOTS-1:0][1:0] slots_state,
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
    input  logic                            gpu_bth_bready,
    // Order table ready after reset
    output logic                            wr_port_init_done
);

  localparam int unsigned ATOM_DEPTH = 2;
  localparam int unsigned ATOM_PENDING_W = 3;

  // Record of a slot, written at issue
  typedef struct packed {
    logic [AXI_ID_W-1:0] id;
    logic                first;
    logic                last;
    logic                atomic;
    logic                half;
  } wr_record_t;

  // Order
  logic       [               SLOTS-1:0] slot_done;
  logic       [               SLOTS-1:0] heads;
  logic                                  pick_valid;
  logic       [              SLOT_W-1:0] pick_slot;
  logic                                  successor_valid;
  logic       [              SLOT_W-1:0] successor_slot;
  logic                                  advance_valid;
  logic       [              SLOT_W-1:0] advance_slot;
  logic                                  issue_first_q;

  // Walker
  logic                                  take_valid;
  logic                                  take_pick;
  logic                                  take_successor;
  logic       [              SLOT_W-1:0] take_slot;
  logic                                  carry_write;
  logic                                  carry_forward_q;
  logic       [          AXI_RESP_W-1:0] carry_forward_data_q;
  logic       [          AXI_RESP_W-1:0] carry_fresh;
  logic                                  retire_valid_q;
  logic                                  retire_fresh_q;
  logic       [              SLOT_W-1:0] retire_slot_q;
  wr_record_t                            record_read_data;
  wr_record_t                            record_held_q;
  wr_record_t                            retire_record;
  logic       [          AXI_RESP_W-1:0] carry_read_data;
  logic       [          AXI_RESP_W-1:0] carry_held_q;
  logic       [          AXI_RESP_W-1:0] retire_carry;
  logic       [          AXI_RESP_W-1:0] retire_resp;
  logic                                  retire_moves;
  logic                                  stage_free;
  logic                                  b_free;
  logic       [      ATOM_PENDING_W-1:0] atom_r_pending_q;
  logic                                  b_atomic_q;
  logic                                  b_hold;
  logic                                  b_taken;
  logic                                  atom_push_ready;

  logic                                  b_valid_q;
  logic       [            AXI_ID_W-1:0] b_id_q;
  logic       [          AXI_RESP_W-1:0] b_resp_q;
  logic       [$clog2(ATOM_DEPTH+1)-1:0] atom_count;
  logic                                  atom_full;
  logic                                  atom_empty;

  // ---------------------------------------------------------------------------
  // Order
  // ---------------------------------------------------------------------------
  // A line before the end of its burst is held while it is the tail, so that
  // a retired line always has the next line of its burst behind it
  bth_port_order u_order (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .port_order_issue_valid    (port_wr_issue_valid),
      .port_order_issue_id       (port_wr_issue_id),
      .port_order_issue_slot     (port_wr_issue_slot),
      .port_order_issue_hold     (!port_wr_issue_last),
      .port_order_done           (slot_done),
      .port_order_take_pick      (take_pick),
      .port_order_take_successor (take_successor),
      .port_order_take_head      (1'b0),
      .port_order_head_slot      ('0),
      .order_port_heads          (heads),
      .order_port_pick_valid     (pick_valid),
      .order_port_pick_slot      (pick_slot),
      .order_port_successor_valid(successor_valid),
      .order_port_successor_slot (successor_slot),
      .order_port_advance_valid  (advance_valid),
      .order_port_advance_slot   (advance_slot),
      .order_port_init_done      (wr_port_init_done)
  );

  // Lines of a burst issue together, so a line after a last line starts one
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_first_q <= 1'b1;
    end else if (port_wr_issue_valid) begin
      issue_first_q <= port_wr_issue_last;
    end
  end

  bth_ram_1r1w #(
      .DEPTH        (SLOTS),
      .WIDTH        ($bits(wr_record_t)),
      .FLOP_MAX_BITS(0)
  ) u_record_ram (
      .clk(clk),
      .read_enable(take_valid),
      .read_address(take_slot),
      .read_data(record_read_data),
      .write_enable(port_wr_issue_valid),
      .write_address(port_wr_issue_slot),
      .write_data({
        port_wr_issue_id,
        issue_first_q,
        port_wr_issue_last,
        port_wr_issue_atomic,
        port_wr_issue_half
      }),
      .write_mask({$bits(wr_record_t) {1'b1}})
  );

  // ---------------------------------------------------------------------------
  // Take
  // ---------------------------------------------------------------------------
  // The order table's pick goes first, so that the late successor never
  // holds up the pick's take
  for (genvar slot = 0; slot < SLOTS; slot++) begin : g_slot
    assign slot_done[slot] = slot_state_e'(slots_state[slot]) != SLOT_PENDING;
  end

  assign stage_free = !retire_valid_q || retire_moves;
  assign take_pick = stage_free && pick_valid;
  assign take_successor = stage_free && !pick_valid && successor_valid;
  assign take_valid = take_pick || take_successor;
  assign take_slot = take_pick ? pick_slot : successor_slot;

  // ---------------------------------------------------------------------------
  // Retire stage
  // ---------------------------------------------------------------------------
  // Records come from the RAMs in the cycle after the take and are held here
  // while the stage waits for B or for the old-value queue
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      retire_valid_q <= 1'b0;
      retire_fresh_q <= 1'b0;
      retire_slot_q  <= '0;
    end else if (stage_free) begin
      retire_valid_q <= take_valid;
      retire_fresh_q <= take_valid;
      retire_slot_q  <= take_slot;
    end else begin
      retire_fresh_q <= 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      record_held_q <= '0;
      carry_held_q  <= AXI_RESP_OKAY;
    end else if (retire_fresh_q) begin
      record_held_q <= record_read_data;
      carry_held_q  <= carry_fresh;
    end
  end

  assign retire_record = retire_fresh_q ? record_read_data : record_held_q;
  assign retire_carry  = retire_fresh_q ? carry_fresh : carry_held_q;

  // Worst response of the burst so far: DECERR above SLVERR above OKAY
  always_comb begin
    logic [AXI_RESP_W-1:0] slot_response;
    slot_response = slot_resp(slot_state_e'(slots_state[retire_slot_q]));
    retire_resp   = slot_response;
    if (!retire_record.first && retire_carry > slot_response) begin
      retire_resp = retire_carry;
    end
  end

  assign b_free = !b_valid_q || b_taken;
  assign retire_moves = retire_valid_q && (!retire_record.last || b_free)
      && (!retire_record.atomic || atom_push_ready);

  // The next line of the burst is this cycle's advance. When it is taken in
  // the same cycle, its carry read misses this write and is forwarded instead.
  assign carry_write = retire_moves && !retire_record.last && advance_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      carry_forward_q      <= 1'b0;
      carry_forward_data_q <= AXI_RESP_OKAY;
    end else begin
      carry_forward_q <= carry_write && take_successor && advance_valid;
      if (carry_write) begin
        carry_forward_data_q <= retire_resp;
      end
    end
  end

  assign carry_fresh = carry_forward_q ? carry_forward_data_q : carry_read_data;

  bth_ram_1r1w #(
      .DEPTH        (SLOTS),
      .WIDTH        (AXI_RESP_W),
      .FLOP_MAX_BITS(0)
  ) u_carry_ram (
      .clk          (clk),
      .read_enable  (take_valid),
      .read_address (take_slot),
      .read_data    (carry_read_data),
      .write_enable (carry_write),
      .write_address(advance_slot),
      .write_data   (retire_resp),
      .write_mask   ({AXI_RESP_W{1'b1}})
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
    end else if ((retire_moves && retire_record.atomic) != rd_wr_atom_sent) begin
      atom_r_pending_q <= rd_wr_atom_sent ? atom_r_pending_q - ATOM_PENDING_W'(1)
          : atom_r_pending_q + ATOM_PENDING_W'(1);
    end
  end

  assign b_hold  = b_atomic_q && atom_r_pending_q != '0;
  assign b_taken = b_valid_q && !b_hold && gpu_bth_bready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      b_valid_q <= 1'b0;
    end else if ((retire_moves && retire_record.last) || b_taken) begin
      b_valid_q <= retire_moves && retire_record.last;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      b_id_q     <= '0;
      b_resp_q   <= AXI_RESP_OKAY;
      b_atomic_q <= 1'b0;
    end else if (retire_moves && retire_record.last) begin
      b_id_q     <= retire_record.id;
      b_resp_q   <= retire_resp;
      b_atomic_q <= retire_record.atomic;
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
      .push_valid(retire_moves && retire_record.atomic),
      .push_ready(atom_push_ready),
      .push_data ({retire_slot_q, retire_record.id, retire_record.half}),
      .pop_valid (wr_rd_atom_valid),
      .pop_ready (rd_wr_atom_ready),
      .pop_data  (wr_rd_atom),
      .count     (atom_count),
      .full      (atom_full),
      .empty     (atom_empty)
  );

  assign wr_slots_free_valid = retire_moves && !retire_record.atomic;
  assign wr_slots_free_slot  = retire_slot_q;

  logic unused_atom;
  assign unused_atom = ^{atom_count, atom_full, atom_empty, heads};

endmodule
