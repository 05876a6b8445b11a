// Data bank rule: at most one access per bank and cycle, atomic stages included
module bth_slice_data_chk
  import bth_pkg::*;
  import bth_slice_pkg::*;
(
    input logic  clk,
    input logic  lookup_read,
    input bank_t lookup_bank,
    input logic  commit_read,
    input logic  commit_write,
    input bank_t commit_bank,
    input logic  fill_access,
    input bank_t fill_bank,
    input logic  result_read,
    input logic  result_write,
    input bank_t result_bank,
    input logic  atomic_read,
    input bank_t atomic_read_bank,
    input logic  atomic_write,
    input bank_t atomic_write_bank
);

  logic [BANKS-1:0] commit_use;
  logic [BANKS-1:0] result_use;
  logic [BANKS-1:0] lookup_use;
  logic [BANKS-1:0] fill_use;
  logic [BANKS-1:0] atomic_use;
  logic             overlap;

  always_comb begin
    commit_use = (commit_read || commit_write) ? (BANKS'(1) << commit_bank) : '0;
    result_use = (result_read || result_write) ? (BANKS'(1) << result_bank) : '0;
    lookup_use = lookup_read ? (BANKS'(1) << lookup_bank) : '0;
    fill_use = fill_access ? (BANKS'(1) << fill_bank) : '0;
    atomic_use = (atomic_read ? (BANKS'(1) << atomic_read_bank) : '0)
        | (atomic_write ? (BANKS'(1) << atomic_write_bank) : '0);
    overlap = ((commit_use & result_use) | (commit_use & lookup_use) | (commit_use & fill_use)
        | (result_use & lookup_use) | (result_use & fill_use) | (lookup_use & fill_use)
        | (atomic_use & (commit_use | result_use | lookup_use | fill_use))) != '0;
  end

  a_one_access_per_bank :
  assert property (@(posedge clk) !overlap)
  else $error("two accesses to one data bank in a cycle");

endmodule

bind bth_slice_data_banks bth_slice_data_chk u_bth_slice_data_chk (
    .clk              (clk),
    .lookup_read      (lookup_read),
    .lookup_bank      (lookup_bank),
    .commit_read      (commit_read),
    .commit_write     (commit_write),
    .commit_bank      (commit_bank),
    .fill_access      (fill_access),
    .fill_bank        (fill_bank),
    .result_read      (result_read),
    .result_write     (result_write),
    .result_bank      (result_bank),
    .atomic_read      (atomic_read),
    .atomic_read_bank (atomic_read_bank),
    .atomic_write     (atomic_write),
    .atomic_write_bank(atomic_write_bank)
);
