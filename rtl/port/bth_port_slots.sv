// Response slots of one port: the free map, the slot held in reserve for the
// next line, and the state of every slot. A line takes the reserved slot, so
// its number is fixed while the request waits at the crossbar, and a new slot
// is reserved in the same cycle.
module bth_port_slots
  import bth_pkg::*;
  import bth_port_pkg::*;
(
    input  logic                          clk,
    input  logic                          rst_n,
    // Reserve
    output logic                          slots_port_reserve_valid,
    output logic        [SLOT_W-1:0]      slots_port_reserve_slot,
    input  logic                          port_slots_issue_valid,
    input  slot_state_e                   port_slots_issue_state,
    // Responses from the slices
    input  logic                          port_slots_rsp_valid,
    input  logic        [SLOT_W-1:0]      port_slots_rsp_slot,
    input  slot_state_e                   port_slots_rsp_state,
    // Releases
    input  logic                          rd_slots_free_valid,
    input  logic        [SLOT_W-1:0]      rd_slots_free_slot,
    input  logic                          wr_slots_free_valid,
    input  logic        [SLOT_W-1:0]      wr_slots_free_slot,
    // State of every slot
    output logic        [ SLOTS-1:0][1:0] slots_state
);

  logic        [ SLOTS-1:0] free_q;
  logic        [ SLOTS-1:0] free_set;
  logic        [ SLOTS-1:0] free_clear;
  logic                     reserve_valid_q;
  logic        [SLOT_W-1:0] reserve_slot_q;
  logic                     reserve_load;
  logic        [SLOT_W-1:0] free_first;
  logic                     free_found;
  slot_state_e              state_q         [SLOTS];

  // Reserve
  bth_ffs #(
      .N(SLOTS)
  ) u_free_first (
      .vector(free_q),
      .index (free_first),
      .found (free_found)
  );

  assign reserve_load = !reserve_valid_q || port_slots_issue_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reserve_valid_q <= 1'b0;
      reserve_slot_q  <= '0;
    end else if (reserve_load) begin
      reserve_valid_q <= free_found;
      reserve_slot_q  <= free_first;
    end
  end

  assign slots_port_reserve_valid = reserve_valid_q;
  assign slots_port_reserve_slot  = reserve_slot_q;

  // Free map
  always_comb begin
    free_set   = '0;
    free_clear = '0;
    if (rd_slots_free_valid) begin
      free_set[rd_slots_free_slot] = 1'b1;
    end
    if (wr_slots_free_valid) begin
      free_set[wr_slots_free_slot] = 1'b1;
    end
    if (reserve_load && free_found) begin
      free_clear[free_first] = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_q <= '1;
    end else if (free_set != '0 || free_clear != '0) begin
      free_q <= (free_q & ~free_clear) | free_set;
    end
  end

  // Slot state
  for (genvar slot = 0; slot < SLOTS; slot++) begin : g_slot
    logic issue_here;
    logic rsp_here;

    assign issue_here = port_slots_issue_valid && reserve_slot_q == SLOT_W'(slot);
    assign rsp_here   = port_slots_rsp_valid && port_slots_rsp_slot == SLOT_W'(slot);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        state_q[slot] <= SLOT_PENDING;
      end else if (issue_here) begin
        state_q[slot] <= port_slots_issue_state;
      end else if (rsp_here) begin
        state_q[slot] <= port_slots_rsp_state;
      end
    end

    assign slots_state[slot] = state_q[slot];
  end

endmodule
