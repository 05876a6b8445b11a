// Data and dirty-mask arrays of one slice: eight banks picked by the low set
// bits, each a single-port data macro (512 bits a line) and a single-port
// mask macro (64 bits a line). The pipeline and the fill engine are arbitrated
// so that a bank sees at most one access per cycle; this module only steers.
module bth_slice_data_banks
  import bth_pkg::*;
  import bth_slice_pkg::*;
(
    input  logic       clk,
    // Compare stage read
    input  logic       lookup_read,
    input  bank_t      lookup_bank,
    input  bank_row_t  lookup_row,
    // Commit stage: read again while held, or write data and mask
    input  logic       commit_read,
    input  logic       commit_write,
    input  bank_t      commit_bank,
    input  bank_row_t  commit_row,
    input  line_data_t commit_write_data,
    input  byte_mask_t commit_write_mask,
    output line_data_t commit_read_data,
    output byte_mask_t commit_read_mask,
    // Fill engine issue step: data only
    input  logic       fill_access,
    input  logic       fill_write,
    input  bank_t      fill_bank,
    input  bank_row_t  fill_row,
    input  line_data_t fill_write_data,
    // Fill engine result step: data only
    input  logic       result_read,
    input  logic       result_write,
    input  bank_t      result_bank,
    input  bank_row_t  result_row,
    input  line_data_t result_write_data,
    output line_data_t result_read_data,
    // Atomic ALU: read in its ALU stage, data and mask written next cycle
    input  logic       atomic_read,
    input  bank_t      atomic_read_bank,
    input  bank_row_t  atomic_read_row,
    input  logic       atomic_write,
    input  bank_t      atomic_write_bank,
    input  bank_row_t  atomic_write_row,
    input  line_data_t atomic_write_data,
    input  byte_mask_t atomic_write_mask,
    output line_data_t atomic_read_data,
    output byte_mask_t atomic_read_mask
);

  logic       [BANKS-1:0] data_enable;
  logic       [BANKS-1:0] data_write_enable;
  bank_row_t  [BANKS-1:0] data_address;
  line_data_t [BANKS-1:0] data_write_data;
  line_data_t [BANKS-1:0] data_read_data;
  logic       [BANKS-1:0] mask_enable;
  logic       [BANKS-1:0] mask_write_enable;
  bank_row_t  [BANKS-1:0] mask_address;
  byte_mask_t [BANKS-1:0] mask_read_data;
  byte_mask_t [BANKS-1:0] mask_write_data;

  // Bank steering
  always_comb begin
    for (int bank = 0; bank < BANKS; bank++) begin
      data_enable[bank] = 1'b0;
      data_write_enable[bank] = 1'b0;
      data_address[bank] = lookup_row;
      data_write_data[bank] = commit_write_data;
      mask_enable[bank] = 1'b0;
      mask_write_enable[bank] = 1'b0;
      mask_address[bank] = lookup_row;
      mask_write_data[bank] = commit_write_mask;

      if (atomic_write && atomic_write_bank == bank_t'(bank)) begin
        data_enable[bank] = 1'b1;
        data_write_enable[bank] = 1'b1;
        data_address[bank] = atomic_write_row;
        data_write_data[bank] = atomic_write_data;
        mask_enable[bank] = 1'b1;
        mask_write_enable[bank] = 1'b1;
        mask_address[bank] = atomic_write_row;
        mask_write_data[bank] = atomic_write_mask;
      end else if (atomic_read && atomic_read_bank == bank_t'(bank)) begin
        data_enable[bank]  = 1'b1;
        data_address[bank] = atomic_read_row;
        mask_enable[bank]  = 1'b1;
        mask_address[bank] = atomic_read_row;
      end else if ((commit_read || commit_write) && commit_bank == bank_t'(bank)) begin
        data_enable[bank] = 1'b1;
        data_write_enable[bank] = commit_write;
        data_address[bank] = commit_row;
        mask_enable[bank] = 1'b1;
        mask_write_enable[bank] = commit_write;
        mask_address[bank] = commit_row;
      end else if ((result_read || result_write) && result_bank == bank_t'(bank)) begin
        data_enable[bank] = 1'b1;
        data_write_enable[bank] = result_write;
        data_address[bank] = result_row;
        data_write_data[bank] = result_write_data;
      end else if (lookup_read && lookup_bank == bank_t'(bank)) begin
        data_enable[bank] = 1'b1;
        mask_enable[bank] = 1'b1;
      end else if (fill_access && fill_bank == bank_t'(bank)) begin
        data_enable[bank] = 1'b1;
        data_write_enable[bank] = fill_write;
        data_address[bank] = fill_row;
        data_write_data[bank] = fill_write_data;
      end
    end
  end

  // Banks
  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    bth_ram_sp #(
        .DEPTH        (BANK_ROWS),
        .WIDTH        (LINE_W),
        .FLOP_MAX_BITS(0)
    ) u_data_ram (
        .clk         (clk),
        .enable      (data_enable[bank]),
        .write_enable(data_write_enable[bank]),
        .address     (data_address[bank]),
        .write_data  (data_write_data[bank]),
        .read_data   (data_read_data[bank])
    );

    bth_ram_sp #(
        .DEPTH        (BANK_ROWS),
        .WIDTH        (MASK_W),
        .FLOP_MAX_BITS(0)
    ) u_mask_ram (
        .clk         (clk),
        .enable      (mask_enable[bank]),
        .write_enable(mask_write_enable[bank]),
        .address     (mask_address[bank]),
        .write_data  (mask_write_data[bank]),
        .read_data   (mask_read_data[bank])
    );
  end

  // Read data of each consumer comes from its own bank of the previous cycle
  assign commit_read_data = data_read_data[commit_bank];
  assign commit_read_mask = mask_read_data[commit_bank];
  assign result_read_data = data_read_data[result_bank];

  // The write stage takes the data that its own read left on the bank
  assign atomic_read_data = data_read_data[atomic_write_bank];
  assign atomic_read_mask = mask_read_data[atomic_write_bank];

endmodule
