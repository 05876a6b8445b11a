// Atomic ALU rules: handoff only when ready, a read is always followed by its
// write, the fill engine's result step keeps its bank, and no lookup of a set
// with a result still to write leaves compare
module bth_slice_atomic_chk
  import bth_pkg::*;
  import bth_slice_pkg::*;
(
    input logic  clk,
    input logic  rst_n,
    input logic  atomic_issue_valid,
    input logic  atomic_issue_ready,
    input logic  atomic_read,
    input bank_t atomic_read_bank,
    input logic  atomic_write,
    input bank_t atomic_write_bank,
    input logic  result_bank_reserve,
    input bank_t result_bank
);

  // Disable through a local net, because Verilator reports SYNCASYNCNET when
  // an asynchronous reset is read directly in disable iff
  logic checks_off;

  assign checks_off = !rst_n;

  a_issue_when_ready :
  assert property (@(posedge clk) disable iff (checks_off)
      atomic_issue_valid |-> atomic_issue_ready)
  else $error("atomic handed over while the ALU stage is held");

  a_write_follows_read :
  assert property (@(posedge clk) disable iff (checks_off)
      atomic_read |=> atomic_write && atomic_write_bank == $past(
      atomic_read_bank
  ))
  else $error("atomic read of bank %0d not followed by its write", $past(atomic_read_bank));

  a_write_only_after_read :
  assert property (@(posedge clk) disable iff (checks_off) atomic_write |-> $past(atomic_read))
  else $error("atomic write without its read");

  a_result_step_keeps_bank :
  assert property (@(posedge clk) disable iff (checks_off)
      !(atomic_read && result_bank_reserve && result_bank == atomic_read_bank))
  else $error("atomic read on bank %0d during the fill engine's result step", atomic_read_bank);

  a_read_not_on_write_bank :
  assert property (@(posedge clk) disable iff (checks_off)
      !(atomic_read && atomic_write && atomic_read_bank == atomic_write_bank))
  else $error("atomic read and write on bank %0d in one cycle", atomic_read_bank);


  // Cover points, atomic unit stalls
  // The commit stage hands over only while ready is high, so the stall is
  // seen as ready low: an atomic held in the ALU stage by a bank conflict.
  c_atomic_issue_stalled :
  cover property (@(posedge clk) disable iff (checks_off) !atomic_issue_ready);

endmodule

bind bth_slice_atomic bth_slice_atomic_chk u_bth_slice_atomic_chk (
    .clk                (clk),
    .rst_n              (rst_n),
    .atomic_issue_valid (atomic_issue_valid),
    .atomic_issue_ready (atomic_issue_ready),
    .atomic_read        (atomic_read),
    .atomic_read_bank   (atomic_read_bank),
    .atomic_write       (atomic_write),
    .atomic_write_bank  (atomic_write_bank),
    .result_bank_reserve(result_bank_reserve),
    .result_bank        (result_bank)
);
