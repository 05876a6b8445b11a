// Generation control. An acquire bumps the generation in every slice at once,
// and every acquire waiting at that moment completes with the same bump. A slice
// may still hold lines of any generation from the one current when its last
// complete scrub pass began, and MSHRs of any generation from its oldest live
// one, so a bump that would make either generation current again waits for a
// newer scrub pass and asks the scrub for priority meanwhile.
module bth_scope_acquire
  import bth_pkg::*;
#(
    parameter int unsigned NUM_SLICES = BUILD_SLICES
) (
    input  logic clk,
    input  logic rst_n,
    // Command slots
    input  logic slots_acquire_pending,
    output logic acquire_slots_bump,
    // Slice status
    input  logic slice_scope_scrub_wrap_p1     [NUM_SLICES],
    input  gen_t slice_scope_scrub_gen_p1      [NUM_SLICES],
    input  logic slice_scope_mshr_live_p1      [NUM_SLICES],
    input  gen_t slice_scope_mshr_oldest_gen_p1[NUM_SLICES],
    // Broadcast
    output logic acquire_slice_gen_bump,
    output logic acquire_slice_scrub_due,
    output logic acquire_slice_scrub_urgent
);

  gen_t                  gen_q;
  gen_t                  floor_q  [NUM_SLICES];
  logic                  bump_q;
  logic                  due_q;
  logic                  urgent_q;

  gen_t                  gen_next;
  logic [NUM_SLICES-1:0] blocked;
  logic [NUM_SLICES-1:0] stale;
  logic                  fire;

  // Generation window
  assign gen_next = gen_q + GEN_W'(1);

  for (genvar s = 0; s < NUM_SLICES; s++) begin : g_slice
    assign blocked[s] = gen_next == floor_q[s] ||
        (slice_scope_mshr_live_p1[s] && gen_next == slice_scope_mshr_oldest_gen_p1[s]);
    assign stale[s] = floor_q[s] != gen_q;

    // After reset every line is invalid, so the window starts at generation 0
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        floor_q[s] <= '0;
      end else if (slice_scope_scrub_wrap_p1[s]) begin
        floor_q[s] <= slice_scope_scrub_gen_p1[s];
      end
    end
  end

  assign fire = slots_acquire_pending && blocked == '0;
  assign acquire_slots_bump = fire;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gen_q <= '0;
    end else if (fire) begin
      gen_q <= gen_next;
    end
  end

  // Broadcast
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bump_q   <= 1'b0;
      due_q    <= 1'b0;
      urgent_q <= 1'b0;
    end else begin
      bump_q   <= fire;
      due_q    <= stale != '0;
      urgent_q <= slots_acquire_pending && blocked != '0;
    end
  end

  assign acquire_slice_gen_bump = bump_q;
  assign acquire_slice_scrub_due = due_q;
  assign acquire_slice_scrub_urgent = urgent_q;

endmodule
