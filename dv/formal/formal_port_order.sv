// bth_port_order against a model of the per-ID lists, on a few slots and IDs
module formal_port_order
  import bth_pkg::*;
  import bth_port_pkg::*;
#(
    parameter int USED_SLOTS = 4,
    parameter int USED_IDS = 2,
    parameter int HEAD_LATENCY = 2
) (
    input logic                clk,
    input logic                rst_n,
    input logic                issue_valid,
    input logic [AXI_ID_W-1:0] issue_id,
    input logic [  SLOT_W-1:0] issue_slot,
    input logic                issue_hold,
    input logic                take_valid,
    input logic [  SLOT_W-1:0] take_slot
);

  localparam int WAIT_WIDTH = $clog2(HEAD_LATENCY + 2);

  logic                  started_q = 1'b0;
  logic                  checks_on;
  logic [     SLOTS-1:0] offered;
  logic                  advance_valid;
  logic [    SLOT_W-1:0] advance_slot;

  // Model: live slots, their IDs and holds, and issue order between them
  logic [     SLOTS-1:0] live_q;
  logic [  AXI_ID_W-1:0] id_q             [USED_SLOTS];
  logic [USED_SLOTS-1:0] hold_q;
  logic [USED_SLOTS-1:0] older_q          [USED_SLOTS];
  logic [USED_SLOTS-1:0] first_of_id;
  logic [USED_SLOTS-1:0] has_younger;
  logic [  AXI_ID_W-1:0] taken_id_q;

  // Reset in the first cycle only
  always_ff @(posedge clk) started_q <= 1'b1;
  always_comb assume (rst_n == started_q);
  assign checks_on = started_q && rst_n;

  bth_port_order u_order (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .port_order_issue_valid  (issue_valid),
      .port_order_issue_id     (issue_id),
      .port_order_issue_slot   (issue_slot),
      .port_order_issue_hold   (issue_hold),
      .port_order_take_valid   (take_valid),
      .port_order_take_slot    (take_slot),
      .order_port_heads        (offered),
      .order_port_advance_valid(advance_valid),
      .order_port_advance_slot (advance_slot)
  );

  // Issues go to a free slot of the first few, never the one taken now, and
  // only an offered head is taken. The table keeps its full slot and ID
  // space, which the package fixes.
  always_comb begin
    if (issue_valid) begin
      assume (issue_slot < SLOT_W'(USED_SLOTS));
      assume (issue_id < AXI_ID_W'(USED_IDS));
      assume (!live_q[issue_slot]);
      assume (!(take_valid && take_slot == issue_slot));
    end
    if (take_valid) begin
      assume (offered[take_slot]);
    end
  end

  // Model update
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_q <= '0;
      hold_q <= '0;
      taken_id_q <= '0;
      for (int slot = 0; slot < USED_SLOTS; slot++) begin
        id_q[slot] <= '0;
        older_q[slot] <= '0;
      end
    end else begin
      for (int slot = 0; slot < USED_SLOTS; slot++) begin
        if (take_valid && take_slot == SLOT_W'(slot)) begin
          live_q[slot]  <= 1'b0;
          older_q[slot] <= '0;
          taken_id_q    <= id_q[slot];
        end else if (issue_valid && issue_slot == SLOT_W'(slot)) begin
          live_q[slot]  <= 1'b1;
          id_q[slot]    <= issue_id;
          hold_q[slot]  <= issue_hold;
          older_q[slot] <= '0;
        end else begin
          for (int other = 0; other < USED_SLOTS; other++) begin
            if (take_valid && take_slot == SLOT_W'(other)) begin
              older_q[slot][other] <= 1'b0;
            end else if (issue_valid && issue_slot == SLOT_W'(other)) begin
              older_q[slot][other] <= live_q[slot];
            end
          end
        end
      end
    end
  end

  // First live slot of its ID, and slots with a younger one of the same ID
  always_comb begin
    for (int slot = 0; slot < USED_SLOTS; slot++) begin
      first_of_id[slot] = live_q[slot];
      has_younger[slot] = 1'b0;
      for (int other = 0; other < USED_SLOTS; other++) begin
        if (live_q[other] && id_q[other] == id_q[slot]) begin
          if (older_q[other][slot]) begin
            first_of_id[slot] = 1'b0;
          end
          if (older_q[slot][other]) begin
            has_younger[slot] = 1'b1;
          end
        end
      end
    end
  end

  // Lists of one ID leave in issue order, and only live slots are heads
  always_comb begin
    if (checks_on) begin
      assert ((offered & ~live_q) == '0);
      assert ((u_order.heads_q & ~live_q) == '0);
      assert ((u_order.live_tail_q & ~live_q) == '0);
      for (int slot = 0; slot < USED_SLOTS; slot++) begin
        if (u_order.heads_q[slot]) begin
          assert (first_of_id[slot]);
        end
      end
    end
  end

  // A successor becomes a head once, is live and has the ID of the slot
  // taken before it
  always_comb begin
    if (checks_on && advance_valid) begin
      assert (live_q[advance_slot]);
      assert (!u_order.heads_q[advance_slot]);
      for (int slot = 0; slot < USED_SLOTS; slot++) begin
        if (advance_slot == SLOT_W'(slot)) begin
          assert (id_q[slot] == taken_id_q);
        end
      end
    end
  end

  // Every first slot of an ID is a head within HEAD_LATENCY cycles, and a
  // held head is offered once a younger slot of its ID follows it
  for (genvar slot = 0; slot < USED_SLOTS; slot++) begin : g_progress
    logic [WAIT_WIDTH-1:0] head_wait_q;
    logic [WAIT_WIDTH-1:0] offer_wait_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        head_wait_q <= '0;
      end else if (!first_of_id[slot] || u_order.heads_q[slot]) begin
        head_wait_q <= '0;
      end else if (head_wait_q <= WAIT_WIDTH'(HEAD_LATENCY)) begin
        head_wait_q <= head_wait_q + WAIT_WIDTH'(1);
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        offer_wait_q <= '0;
      end else if (!u_order.heads_q[slot] || offered[slot] || !(has_younger[slot] || !hold_q[slot])) begin
        offer_wait_q <= '0;
      end else if (offer_wait_q <= WAIT_WIDTH'(HEAD_LATENCY)) begin
        offer_wait_q <= offer_wait_q + WAIT_WIDTH'(1);
      end
    end

    always_comb begin
      if (checks_on) begin
        assert (head_wait_q <= WAIT_WIDTH'(HEAD_LATENCY));
        assert (offer_wait_q <= WAIT_WIDTH'(HEAD_LATENCY));
      end
    end
  end

  // Reach of the bounded proof: a successor taken, and a taken slot issued
  // again behind a live slot of its ID
  logic [USED_SLOTS-1:0] taken_once_q;
  logic [USED_SLOTS-1:0] advanced_q;
  logic                  issue_behind;

  always_comb begin
    issue_behind = 1'b0;
    for (int slot = 0; slot < USED_SLOTS; slot++) begin
      if (live_q[slot] && id_q[slot] == issue_id) begin
        issue_behind = 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      taken_once_q <= '0;
      advanced_q   <= '0;
    end else begin
      for (int slot = 0; slot < USED_SLOTS; slot++) begin
        if (take_valid && take_slot == SLOT_W'(slot)) begin
          taken_once_q[slot] <= 1'b1;
        end
        if (advance_valid && advance_slot == SLOT_W'(slot)) begin
          advanced_q[slot] <= 1'b1;
        end else if (take_valid && take_slot == SLOT_W'(slot)) begin
          advanced_q[slot] <= 1'b0;
        end
      end
    end
  end

  always_comb begin
    if (checks_on) begin
      cover (take_valid && advanced_q[take_slot]);
      cover (issue_valid && taken_once_q[issue_slot] && issue_behind);
    end
  end

endmodule
