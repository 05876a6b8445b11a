// Host-access master rules: AXI handshakes, the outstanding limit, write
// order and read-after-write
module bth_inbound_chk
  import bth_pkg::*;
#(
    parameter int OUTSTANDING = 64,
    parameter int WAIT_SLOTS  = 2,
    parameter int COUNT_W     = 7,
    parameter int RING_W      = 6,
    parameter int READ_IDS    = 64
) (
    input logic                         clk,
    input logic                         rst_n,
    input logic                         active_q,
    // Master
    input logic       [   MEM_ID_W-1:0] bth_gmem_awid,
    input logic       [     ADDR_W-1:0] bth_gmem_awaddr,
    input logic                         bth_gmem_awvalid,
    input logic                         gmem_bth_awready,
    input logic       [ MEM_DATA_W-1:0] bth_gmem_wdata,
    input logic       [ MEM_STRB_W-1:0] bth_gmem_wstrb,
    input logic                         bth_gmem_wvalid,
    input logic                         gmem_bth_wready,
    input logic       [   MEM_ID_W-1:0] bth_gmem_arid,
    input logic       [     ADDR_W-1:0] bth_gmem_araddr,
    input logic                         bth_gmem_arvalid,
    input logic                         gmem_bth_arready,
    input logic                         bth_gmem_bready,
    input logic                         bth_gmem_rready,
    // State
    input logic       [    COUNT_W-1:0] outstanding_q,
    input logic       [OUTSTANDING-1:0] ring_live_q,
    input line_hash_t                   ring_hash_q      [OUTSTANDING],
    input logic       [     RING_W-1:0] ring_head_q,
    input logic       [     RING_W-1:0] ring_tail_q,
    input logic       [OUTSTANDING-1:0] ring_retire,
    input logic       [    COUNT_W-1:0] aw_pending_q,
    input logic       [   READ_IDS-1:1] read_id_free_q,
    input logic                         write_take,
    input logic                         read_take,
    input logic                         write_skid_load,
    input logic                         write_stage_load,
    input logic                         read_skid_valid_q,
    input logic                         read_skid_load,
    input logic                         intake_load,
    input logic                         intake_valid_q,
    input logic                         intake_parks,
    input logic       [ WAIT_SLOTS-1:0] wait_valid_q,
    input logic       [ WAIT_SLOTS-1:0] wait_free_pick,
    input logic       [ WAIT_SLOTS-1:0] wait_pick,
    input logic       [OUTSTANDING-1:0] wait_blocker_q   [ WAIT_SLOTS],
    input logic                         ar_issue,
    input line_addr_t                   ar_line
);

  logic checks_off;

  assign checks_off = !rst_n;

  // ---------------------------------------------------------------------------
  // AXI handshakes
  // ---------------------------------------------------------------------------
  a_aw_held :
  assert property (@(posedge clk) disable iff (checks_off)
      bth_gmem_awvalid && !gmem_bth_awready |=> bth_gmem_awvalid && $stable(
      bth_gmem_awaddr
  ) && $stable(
      bth_gmem_awid
  ))
  else $error("inbound: AW dropped or changed before AWREADY");

  a_w_held :
  assert property (@(posedge clk) disable iff (checks_off)
      bth_gmem_wvalid && !gmem_bth_wready |=> bth_gmem_wvalid && $stable(
      bth_gmem_wdata
  ) && $stable(
      bth_gmem_wstrb
  ))
  else $error("inbound: W dropped or changed before WREADY");

  a_ar_held :
  assert property (@(posedge clk) disable iff (checks_off)
      bth_gmem_arvalid && !gmem_bth_arready |=> bth_gmem_arvalid && $stable(
      bth_gmem_araddr
  ) && $stable(
      bth_gmem_arid
  ))
  else $error("inbound: AR dropped or changed before ARREADY");

  a_write_id :
  assert property (@(posedge clk) disable iff (checks_off) bth_gmem_awvalid |-> bth_gmem_awid == '0)
  else $error("inbound: write with an AWID other than 0");

  a_read_id :
  assert property (@(posedge clk) disable iff (checks_off)
      bth_gmem_arvalid |-> bth_gmem_arid != '0 && !read_id_free_q[bth_gmem_arid])
  else $error("inbound: read ID 0 or an ID not allocated");

  a_ready_in_reset :
  assert property (@(posedge clk) disable iff (checks_off)
      !active_q |-> !bth_gmem_bready && !bth_gmem_rready)
  else $error("inbound: B or R taken before the unit is active");

  // ---------------------------------------------------------------------------
  // Outstanding count
  // ---------------------------------------------------------------------------
  a_outstanding_limit :
  assert property (@(posedge clk) disable iff (checks_off) outstanding_q <= COUNT_W'(OUTSTANDING))
  else $error("inbound: %0d transactions outstanding", outstanding_q);

  a_outstanding_books :
  assert property (@(posedge clk) disable iff (checks_off) 32'(outstanding_q) == $countones(
      ring_live_q
  ) + $countones(
      ~read_id_free_q
  ))
  else
    $error(
        "inbound: outstanding count %0d disagrees with %0d writes and %0d reads",
        outstanding_q,
        $countones(
            ring_live_q
        ),
        $countones(
            ~read_id_free_q
        )
    );

  a_aw_within_ring :
  assert property (@(posedge clk) disable iff (checks_off) 32'(aw_pending_q) <= $countones(
      ring_live_q
  ))
  else $error("inbound: more writes on the master than in the ring");

  // ---------------------------------------------------------------------------
  // Write order
  // ---------------------------------------------------------------------------
  // Live ring entries run from the head to the tail, and a B retires the head
  logic [RING_W-1:0] ring_distance;
  logic [  RING_W:0] ring_span;

  assign ring_distance = ring_tail_q - ring_head_q;
  assign ring_span = (ring_distance == '0 && ring_live_q[ring_head_q]) ? (RING_W + 1)'(OUTSTANDING)
      : {1'b0, ring_distance};

  a_ring_contiguous :
  assert property (@(posedge clk) disable iff (checks_off) 32'(ring_span) == $countones(
      ring_live_q
  ))
  else $error("inbound: live ring entries are not contiguous from the head");

  a_retire_head :
  assert property (@(posedge clk) disable iff (checks_off)
      ring_retire != '0 |-> ring_retire == (OUTSTANDING'(1) << ring_head_q) && ring_live_q[ring_head_q])
  else $error("inbound: a B retired a write other than the oldest");

  a_no_ring_overflow :
  assert property (@(posedge clk) disable iff (checks_off) write_take |-> !ring_live_q[ring_tail_q])
  else $error("inbound: write taken into a live ring entry");

  // ---------------------------------------------------------------------------
  // Read after write
  // ---------------------------------------------------------------------------
  // Cycle stamps of ring entries and of reads, kept here only: a read may
  // not reach AR while a write to its line taken before it has no B.
  logic [31:0] now_q;
  logic [31:0] ring_stamp_q      [OUTSTANDING];
  logic [31:0] read_skid_stamp_q;
  logic [31:0] intake_stamp_q;
  logic [31:0] wait_stamp_q      [ WAIT_SLOTS];
  logic [31:0] issue_stamp;
  logic        raw_violation;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      now_q <= '0;
    end else begin
      now_q <= now_q + 32'd1;
    end
  end

  always_ff @(posedge clk) begin
    if (write_take) begin
      ring_stamp_q[ring_tail_q] <= now_q;
    end
    if (read_skid_load) begin
      read_skid_stamp_q <= now_q;
    end
    if (intake_load) begin
      intake_stamp_q <= read_skid_valid_q ? read_skid_stamp_q : now_q;
    end
    for (int slot = 0; slot < WAIT_SLOTS; slot++) begin
      if (intake_parks && wait_free_pick[slot]) begin
        wait_stamp_q[slot] <= intake_stamp_q;
      end
    end
  end

  always_comb begin
    issue_stamp = intake_stamp_q;
    for (int slot = 0; slot < WAIT_SLOTS; slot++) begin
      if (wait_pick[slot]) begin
        issue_stamp = wait_stamp_q[slot];
      end
    end
    raw_violation = 1'b0;
    for (int slot = 0; slot < OUTSTANDING; slot++) begin
      if (ring_live_q[slot] && !ring_retire[slot] && ring_hash_q[slot] == line_hash(
              ar_line
          ) && ring_stamp_q[slot] < issue_stamp) begin
        raw_violation = 1'b1;
      end
    end
  end

  a_read_after_write :
  assert property (@(posedge clk) disable iff (checks_off) ar_issue |-> !raw_violation)
  else $error("inbound: read of line %011h sent before the B of an earlier write to it", ar_line);

  // A request taken from a link lands in its skid or goes straight on
  a_write_lands :
  assert property (@(posedge clk) disable iff (checks_off)
      write_take |-> write_stage_load || write_skid_load)
  else $error("inbound: write taken from a link without a place");

  a_read_lands :
  assert property (@(posedge clk) disable iff (checks_off)
      read_take |-> intake_load || read_skid_load)
  else $error("inbound: read taken from a link without a place");

  a_park_only_when_intake :
  assert property (@(posedge clk) disable iff (checks_off) intake_parks |-> intake_valid_q)
  else $error("inbound: park without a read");

  for (genvar slot = 0; slot < WAIT_SLOTS; slot++) begin : g_wait
    logic [OUTSTANDING-1:0] blocker;
    logic [OUTSTANDING-1:0] blocker_before_q;
    logic                   waiting_before_q;

    assign blocker = wait_blocker_q[slot];

    // Last cycle's mask of a slot that was waiting and not refilled
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        waiting_before_q <= 1'b0;
      end else begin
        waiting_before_q <= wait_valid_q[slot] && !(intake_parks && wait_free_pick[slot]);
      end
    end

    always_ff @(posedge clk) begin
      blocker_before_q <= blocker;
    end

    a_blocker_only_shrinks :
    assert property (@(posedge clk) disable iff (checks_off)
        waiting_before_q |-> (blocker & ~blocker_before_q) == '0)
    else $error("inbound: wait slot %0d gained a blocker", slot);

    a_blockers_live :
    assert property (@(posedge clk) disable iff (checks_off)
        wait_valid_q[slot] |-> (blocker & ~ring_live_q) == '0)
    else $error("inbound: wait slot %0d waits for a write that has its B", slot);
  end


  // Cover points, outstanding host accesses
  c_outstanding_full :
  cover property (@(posedge clk) disable iff (checks_off) outstanding_q == COUNT_W'(OUTSTANDING));
  c_read_ids_exhausted :
  cover property (@(posedge clk) disable iff (checks_off) active_q && read_id_free_q == '0);
  c_request_parks :
  cover property (@(posedge clk) disable iff (checks_off) intake_parks);
  c_wait_slots_full :
  cover property (@(posedge clk) disable iff (checks_off) &wait_valid_q);
  c_write_skid :
  cover property (@(posedge clk) disable iff (checks_off) write_skid_load);
  c_read_skid :
  cover property (@(posedge clk) disable iff (checks_off) read_skid_load);

endmodule
