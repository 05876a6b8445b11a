// MSHR waiting lists: a secondary miss joins only the MSHR of its own line
module bth_slice_join_chk
  import bth_pkg::*;
(
    input logic       clk,
    input logic       rst_n,
    input logic       commit_alloc,
    input logic       commit_append,
    input mshr_id_t   commit_index,
    input line_addr_t commit_line
);

  logic checks_off;

  assign checks_off = !rst_n;

  // Line of each MSHR, taken when its allocation commits
  line_addr_t [MSHRS-1:0] line_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      line_q <= '0;
    end else if (commit_alloc) begin
      line_q[commit_index] <= commit_line;
    end
  end

  a_join_own_line :
  assert property (@(posedge clk) disable iff (checks_off)
      commit_append |-> line_q[commit_index] == commit_line)
  else
    $error("line %0h joins MSHR %0d of line %0h", commit_line, commit_index, line_q[commit_index]);

endmodule

bind bth_slice bth_slice_join_chk u_bth_slice_join_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .commit_alloc (commit_alloc_s3),
    .commit_append(commit_append_s3),
    .commit_index (commit_index_s3),
    .commit_line  (commit_cmd_s3.op.line_addr)
);
