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

  // ALU stage
  logic               alu_valid_q;
  atom_issue_t        alu_q;
  logic               alu_go;
  bank_t              alu_bank;
  logic        [63:0] old_value;
  logic        [63:0] new_value;

  // Write stage
  logic               write_valid_q;
  set_t               write_set_q;
  way_t               write_way_q;
  logic               write_old_dirty_q;
  logic               write_wide_q;
  byte_mask_t         write_bytes_q;
  logic        [63:0] write_value_q;
  line_data_t         write_value_line;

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

  always_ff @(posedge clk) begin
    if (atomic_issue_ready && atomic_issue_valid) begin
      alu_q <= atomic_issue;
    end
  end

  // Operation
  always_comb begin
    logic [31:0] old_low;
    logic [31:0] operand_low;
    old_low = alu_q.atom.offset[2] ? alu_q.old_word[63:32] : alu_q.old_word[31:0];
    operand_low = alu_q.atom.operand[31:0];
    old_value = alu_q.atom.wide ? alu_q.old_word : {32'b0, old_low};
    new_value = old_value;
    if (alu_q.atom.wide) begin
      unique case (alu_q.atom.op)
        ATOM_ADD: new_value = old_value + alu_q.atom.operand;
        ATOM_SMIN:
        new_value = ($signed(alu_q.atom.operand) < $signed(old_value)) ? alu_q.atom.operand :
            old_value;
        ATOM_SMAX:
        new_value = ($signed(alu_q.atom.operand) > $signed(old_value)) ? alu_q.atom.operand :
            old_value;
        ATOM_UMIN: new_value = (alu_q.atom.operand < old_value) ? alu_q.atom.operand : old_value;
        ATOM_UMAX: new_value = (alu_q.atom.operand > old_value) ? alu_q.atom.operand : old_value;
        ATOM_AND: new_value = old_value & alu_q.atom.operand;
        ATOM_OR: new_value = old_value | alu_q.atom.operand;
        ATOM_XOR: new_value = old_value ^ alu_q.atom.operand;
        ATOM_XCHG: new_value = alu_q.atom.operand;
        ATOM_CAS: new_value = (old_value == alu_q.atom.operand) ? alu_q.atom.swap : old_value;
        default: new_value = old_value;
      endcase
    end else begin
      unique case (alu_q.atom.op)
        ATOM_ADD: new_value[31:0] = old_low + operand_low;
        ATOM_SMIN:
        new_value[31:0] = ($signed(operand_low) < $signed(old_low)) ? operand_low : old_low;
        ATOM_SMAX:
        new_value[31:0] = ($signed(operand_low) > $signed(old_low)) ? operand_low : old_low;
        ATOM_UMIN: new_value[31:0] = (operand_low < old_low) ? operand_low : old_low;
        ATOM_UMAX: new_value[31:0] = (operand_low > old_low) ? operand_low : old_low;
        ATOM_AND: new_value[31:0] = old_low & operand_low;
        ATOM_OR: new_value[31:0] = old_low | operand_low;
        ATOM_XOR: new_value[31:0] = old_low ^ operand_low;
        ATOM_XCHG: new_value[31:0] = operand_low;
        ATOM_CAS: new_value[31:0] = (old_low == operand_low) ? alu_q.atom.swap[31:0] : old_low;
        default: new_value[31:0] = old_low;
      endcase
    end
  end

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
