// Data bank rule: at most one access per bank and cycle, atomic stages included
module bth_slice_data_chk
  import bth_pkg::*;
  import bth_slice_pkg::*;
(
    input logic  clk,
    input logic  rst_n,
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
  logic             checks_off;

  assign checks_off = !rst_n;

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
  assert property (@(posedge clk) disable iff (checks_off) !overlap)
  else $error("two accesses to one data bank in a cycle");

endmodule

// Bound to the slice for its reset, because the banks have none. In simulation
// a reset that is already low at power-up has no edge, so the stages that
// drive the banks keep their random state until the first clock edge.
bind bth_slice bth_slice_data_chk u_bth_slice_data_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .lookup_read      (u_banks.lookup_read),
    .lookup_bank      (u_banks.lookup_bank),
    .commit_read      (u_banks.commit_read),
    .commit_write     (u_banks.commit_write),
    .commit_bank      (u_banks.commit_bank),
    .fill_access      (u_banks.fill_access),
    .fill_bank        (u_banks.fill_bank),
    .result_read      (u_banks.result_read),
    .result_write     (u_banks.result_write),
    .result_bank      (u_banks.result_bank),
    .atomic_read      (u_banks.atomic_read),
    .atomic_read_bank (u_banks.atomic_read_bank),
    .atomic_write     (u_banks.atomic_write),
    .atomic_write_bank(u_banks.atomic_write_bank)
);
