// Device-scope atomic ALU of one slice, two stages behind the commit stage.
// The ALU stage computes the new value from the old word and reads the frame
// again; the write stage merges the value into that line and writes data and
// dirty mask back. The ALU stage yields only to the fill engine's result
// step and to the write of the atomic ahead of it, so a read is always
// followed by its write in the next cycle.
module bth_slice_atomic
  import bth_pkg::*;
  import bth_slice_pkg::*;
(
    input  logic        clk,
    input  logic        rst_n,
    // From the commit stage
    input  logic        atomic_issue_valid,
    input  atom_issue_t atomic_issue,
    output logic        atomic_issue_ready,
    // Fill engine result step
    input  logic        result_bank_reserve,
    input  bank_t       result_bank,
    // Data banks
    output logic        atomic_read,
    output bank_t       atomic_read_bank,
    output bank_row_t   atomic_read_row,
    output logic        atomic_write,
    output bank_t       atomic_write_bank,
    output bank_row_t   atomic_write_row,
    output line_data_t  atomic_write_data,
    output byte_mask_t  atomic_write_mask,
    input  line_data_t  atomic_read_data,
    input  byte_mask_t  atomic_read_mask,
    // Sets with a result still to write
    output logic        atomic_busy_s4,
    output set_t        atomic_set_s4,
    output logic        atomic_busy_s5,
    output set_t        atomic_set_s5
);

  typedef struct packed {
    logic take_sum;
    logic take_min;
    logic take_max;
    logic take_logic;
    logic take_exchange;
    logic take_cas;
    logic signed_compare;
    logic subtract;
    logic upper_lane;
  } alu_control_t;

  // ALU stage
  logic                alu_valid_q;
  atom_issue_t         alu_q;
  logic                alu_go;
  bank_t               alu_bank;
  logic         [63:0] old_value;
  logic         [63:0] new_value;
  logic         [63:0] alu_operand;
  alu_control_t        issue_control;
  alu_control_t        alu_control_q;
  logic         [63:0] alu_addend_q;
  logic                take_operand;
  logic                take_swap;
  logic                take_old;
  logic         [32:0] low_sum;
  logic         [32:0] high_sum;
  logic         [63:0] sum;
  logic                old_less;
  logic                old_equal;
  logic         [63:0] logic_value;

  // Write stage
  logic                write_valid_q;
  set_t                write_set_q;
  way_t                write_way_q;
  logic                write_old_dirty_q;
  logic                write_wide_q;
  byte_mask_t          write_bytes_q;
  logic         [63:0] write_value_q;
  line_data_t          write_value_line;

  assign alu_bank = set_bank(alu_q.set);
  assign alu_go = alu_valid_q && !(result_bank_reserve && result_bank == alu_bank)
      && !(write_valid_q && set_bank(
      write_set_q
  ) == alu_bank);
  assign atomic_issue_ready = !alu_valid_q || alu_go;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alu_valid_q <= 1'b0;
    end else if (atomic_issue_ready) begin
      alu_valid_q <= atomic_issue_valid;
    end
  end

  // Operation decode
  // The decode and the adder's second input are formed here from the commit
  // stage's flops, to keep the subtract select's fan-out of 64 out of the
  // ALU stage.
  always_comb begin
    issue_control.take_sum = atomic_issue.atom.op == ATOM_ADD;
    issue_control.take_min = atomic_issue.atom.op inside {ATOM_SMIN, ATOM_UMIN};
    issue_control.take_max = atomic_issue.atom.op inside {ATOM_SMAX, ATOM_UMAX};
    issue_control.take_logic = atomic_issue.atom.op inside {ATOM_AND, ATOM_OR, ATOM_XOR};
    issue_control.take_exchange = atomic_issue.atom.op == ATOM_XCHG;
    issue_control.take_cas = atomic_issue.atom.op == ATOM_CAS;
    issue_control.signed_compare = atomic_issue.atom.op inside {ATOM_SMIN, ATOM_SMAX};
    issue_control.subtract = issue_control.take_min || issue_control.take_max;
    issue_control.upper_lane = atomic_issue.atom.offset[2] && !atomic_issue.atom.wide;
  end

  always_ff @(posedge clk) begin
    if (atomic_issue_ready && atomic_issue_valid) begin
      alu_q         <= atomic_issue;
      alu_control_q <= issue_control;
      alu_addend_q  <= atomic_issue.atom.operand ^ {64{issue_control.subtract}};
    end
  end

  assign alu_operand = alu_q.atom.operand;

  // Lane alignment
  assign old_value = {
    alu_q.old_word[63:32], alu_control_q.upper_lane ? alu_q.old_word[63:32] : alu_q.old_word[31:0]
  };

  // Adder
  // One adder serves add and the compares: for min and max it forms
  // old - operand, and the compare is taken from its carry into bit 32 or 64,
  // so no comparator sits beside it. The halves are added apart only to bring
  // out the carry into bit 32.
  assign low_sum = {1'b0, old_value[31:0]} + {1'b0, alu_addend_q[31:0]}
      + 33'(alu_control_q.subtract);
  assign high_sum = {1'b0, old_value[63:32]} + {1'b0, alu_addend_q[63:32]} + 33'(low_sum[32]);
  assign sum = {high_sum[31:0], low_sum[31:0]};

  // Compares
  // The sign of old - operand, widened by one bit, tells old < operand.
  always_comb begin
    if (alu_q.atom.wide) begin
      old_less = alu_control_q.signed_compare ? (old_value[63] ^ alu_addend_q[63] ^ high_sum[32])
          : !high_sum[32];
      old_equal = old_value == alu_operand;
    end else begin
      old_less = alu_control_q.signed_compare ? (old_value[31] ^ alu_addend_q[31] ^ low_sum[32])
          : !low_sum[32];
      old_equal = old_value[31:0] == alu_operand[31:0];
    end
  end

  // Result select
  // The upper word of a 32-bit result is left as it falls, because the write
  // stage takes only the low word then.
  always_comb begin
    unique case (alu_q.atom.op)
      ATOM_AND: logic_value = old_value & alu_operand;
      ATOM_OR:  logic_value = old_value | alu_operand;
      default:  logic_value = old_value ^ alu_operand;
    endcase
  end

  assign take_operand = alu_control_q.take_exchange || (alu_control_q.take_min && !old_less)
      || (alu_control_q.take_max && old_less);
  assign take_swap = alu_control_q.take_cas && old_equal;
  assign take_old = !(alu_control_q.take_sum || alu_control_q.take_logic || take_operand
      || take_swap);
  assign new_value = ({64{alu_control_q.take_sum}} & sum)
      | ({64{alu_control_q.take_logic}} & logic_value) | ({64{take_operand}} & alu_operand)
      | ({64{take_swap}} & alu_q.atom.swap) | ({64{take_old}} & old_value);

  assign atomic_read = alu_go;
  assign atomic_read_bank = alu_bank;
  assign atomic_read_row = frame_row(alu_q.set, alu_q.way);
  assign atomic_busy_s4 = alu_valid_q;
  assign atomic_set_s4 = alu_q.set;

  // Write stage, always in the cycle after the read
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_valid_q <= 1'b0;
    end else begin
      write_valid_q <= alu_go;
    end
  end

  always_ff @(posedge clk) begin
    if (alu_go) begin
      write_set_q       <= alu_q.set;
      write_way_q       <= alu_q.way;
      write_old_dirty_q <= alu_q.old_dirty;
      write_wide_q      <= alu_q.atom.wide;
      write_bytes_q     <= atom_bytes(alu_q.atom);
      write_value_q     <= new_value;
    end
  end

  always_comb begin
    for (int word = 0; word < LINE_W / 64; word++) begin
      write_value_line[word*64+:64] = write_wide_q ? write_value_q
          : {write_value_q[31:0], write_value_q[31:0]};
    end
  end

  // The mask read back means something only if the frame was dirty before
  // the atomic
  assign atomic_write = write_valid_q;
  assign atomic_write_bank = set_bank(write_set_q);
  assign atomic_write_row = frame_row(write_set_q, write_way_q);
  assign atomic_write_data = merge_bytes(atomic_read_data, write_value_line, write_bytes_q);
  assign atomic_write_mask = (write_old_dirty_q ? atomic_read_mask : '0) | write_bytes_q;
  assign atomic_busy_s5 = write_valid_q;
  assign atomic_set_s5 = write_set_q;

endmodule
