// Dirty-frame counters of one slice. A dirty unshared frame counts for its
// owner and a dirty shared frame for the shared counter; each update takes the
// frame out of the counter of its old state and into that of its new one.
module bth_slice_scan_count
  import bth_pkg::*;
#(
    parameter  int unsigned NUM_CTX = BUILD_CTX,
    localparam int unsigned COUNT_W = $clog2(FRAMES + 1)
) (
    input  logic                                  clk,
    input  logic                                  rst_n,
    // Updates from the tag pipeline
    input  logic                                  tag_scan_upd_valid,
    input  dirty_upd_t                            tag_scan_upd,
    // Counts
    output logic       [NUM_CTX-1:0][COUNT_W-1:0] count_ctx_frames,
    output logic       [COUNT_W-1:0]              count_shared_frames,
    output ctx_vec_t                              scan_stat_ctx_clean,
    output logic                                  scan_stat_shared_clean
);

  logic old_counted;
  logic new_counted;
  logic old_shared_counted;
  logic new_shared_counted;
  logic shared_increment;
  logic shared_decrement;
  logic [COUNT_W-1:0] shared_count_q;

  // Old and new contributions
  assign old_counted = tag_scan_upd_valid && tag_scan_upd.old_dirty && !tag_scan_upd.old_shared;
  assign new_counted = tag_scan_upd_valid && tag_scan_upd.new_dirty && !tag_scan_upd.new_shared;
  assign old_shared_counted = tag_scan_upd_valid && tag_scan_upd.old_dirty
      && tag_scan_upd.old_shared;
  assign new_shared_counted = tag_scan_upd_valid && tag_scan_upd.new_dirty
      && tag_scan_upd.new_shared;

  // Context counters
  for (genvar ctx = 0; ctx < MAX_CTX; ctx++) begin : g_ctx
    if (ctx < NUM_CTX) begin : g_counter
      logic               increment;
      logic               decrement;
      logic [COUNT_W-1:0] count_q;

      assign increment = new_counted && (tag_scan_upd.new_owner == CTX_W'(ctx));
      assign decrement = old_counted && (tag_scan_upd.old_owner == CTX_W'(ctx));

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          count_q <= '0;
        end else if (increment != decrement) begin
          count_q <= increment ? count_q + COUNT_W'(1) : count_q - COUNT_W'(1);
        end
      end

      assign count_ctx_frames[ctx] = count_q;
      assign scan_stat_ctx_clean[ctx] = count_q == '0;
    end else begin : g_absent
      assign scan_stat_ctx_clean[ctx] = 1'b1;
    end
  end

  // Shared counter
  assign shared_increment = new_shared_counted && !old_shared_counted;
  assign shared_decrement = old_shared_counted && !new_shared_counted;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shared_count_q <= '0;
    end else if (shared_increment || shared_decrement) begin
      shared_count_q <= shared_increment ? shared_count_q + COUNT_W'(1)
          : shared_count_q - COUNT_W'(1);
    end
  end

  assign count_shared_frames = shared_count_q;
  assign scan_stat_shared_clean = shared_count_q == '0;

  // The frame address does not matter to the counts
  logic unused_upd_frame;
  assign unused_upd_frame = ^{tag_scan_upd.set, tag_scan_upd.way};

endmodule
