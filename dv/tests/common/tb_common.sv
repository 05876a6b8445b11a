// Unit test top for the common library, driven by test_common.cpp
module tb_common (
    input logic clk,
    input logic rst_n,

    // Flop FIFO, 16 x 6
    input  logic        fifo_flop_push_valid,
    output logic        fifo_flop_push_ready,
    input  logic [15:0] fifo_flop_push_data,
    output logic        fifo_flop_pop_valid,
    input  logic        fifo_flop_pop_ready,
    output logic [15:0] fifo_flop_pop_data,
    output logic [ 2:0] fifo_flop_count,
    output logic        fifo_flop_full,
    output logic        fifo_flop_empty,

    // RAM FIFO, 72 x 40
    input  logic        fifo_ram_push_valid,
    output logic        fifo_ram_push_ready,
    input  logic [71:0] fifo_ram_push_data,
    output logic        fifo_ram_pop_valid,
    input  logic        fifo_ram_pop_ready,
    output logic [71:0] fifo_ram_pop_data,
    output logic [ 5:0] fifo_ram_count,
    output logic        fifo_ram_full,
    output logic        fifo_ram_empty,

    // Flop FIFO, 8 x 1
    input  logic       fifo_one_push_valid,
    output logic       fifo_one_push_ready,
    input  logic [7:0] fifo_one_push_data,
    output logic       fifo_one_pop_valid,
    input  logic       fifo_one_pop_ready,
    output logic [7:0] fifo_one_pop_data,
    output logic       fifo_one_count,
    output logic       fifo_one_full,
    output logic       fifo_one_empty,

    // RAM FIFO, 8 x 2
    input  logic       fifo_two_push_valid,
    output logic       fifo_two_push_ready,
    input  logic [7:0] fifo_two_push_data,
    output logic       fifo_two_pop_valid,
    input  logic       fifo_two_pop_ready,
    output logic [7:0] fifo_two_pop_data,
    output logic [1:0] fifo_two_count,
    output logic       fifo_two_full,
    output logic       fifo_two_empty,

    // Arbiters, 5 and 8 requesters
    input  logic [4:0] arb5_request,
    input  logic       arb5_advance,
    output logic [4:0] arb5_grant,
    input  logic [7:0] arb8_request,
    input  logic       arb8_advance,
    output logic [7:0] arb8_grant,

    // Single-port RAM, 48 x 40 in flops
    input  logic        sp_flop_enable,
    input  logic        sp_flop_write_enable,
    input  logic [ 5:0] sp_flop_address,
    input  logic [39:0] sp_flop_write_data,
    output logic [39:0] sp_flop_read_data,

    // Single-port RAM, 512 x 512 in macros
    input  logic         sp_macro_enable,
    input  logic         sp_macro_write_enable,
    input  logic [  8:0] sp_macro_address,
    input  logic [511:0] sp_macro_write_data,
    output logic [511:0] sp_macro_read_data,

    // 1R1W RAM, 32 x 24 in flops
    input  logic        rf_flop_read_enable,
    input  logic [ 4:0] rf_flop_read_address,
    output logic [23:0] rf_flop_read_data,
    input  logic        rf_flop_write_enable,
    input  logic [ 4:0] rf_flop_write_address,
    input  logic [23:0] rf_flop_write_data,
    input  logic [23:0] rf_flop_write_mask,

    // 1R1W RAM, 64 x 320 in macros
    input  logic         rf_macro_read_enable,
    input  logic [  5:0] rf_macro_read_address,
    output logic [319:0] rf_macro_read_data,
    input  logic         rf_macro_write_enable,
    input  logic [  5:0] rf_macro_write_address,
    input  logic [319:0] rf_macro_write_data,
    input  logic [319:0] rf_macro_write_mask,

    // 1R1W RAM, 200 x 100 in macros, tiled in depth and width
    input  logic        rf_rows_read_enable,
    input  logic [ 7:0] rf_rows_read_address,
    output logic [99:0] rf_rows_read_data,
    input  logic        rf_rows_write_enable,
    input  logic [ 7:0] rf_rows_write_address,
    input  logic [99:0] rf_rows_write_data,
    input  logic [99:0] rf_rows_write_mask,

    // Find-first-set, 128 and 5 bits
    input  logic [127:0] ffs128_vector,
    output logic [  6:0] ffs128_index,
    output logic         ffs128_found,
    input  logic [  4:0] ffs5_vector,
    output logic [  2:0] ffs5_index,
    output logic         ffs5_found,

    // Reset synchronizers, 2 and 3 stages
    input  logic sync_rst_n,
    output logic sync2_rst_n,
    output logic sync3_rst_n
);

  bth_fifo #(
      .WIDTH(16),
      .DEPTH(6)
  ) u_fifo_flop (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(fifo_flop_push_valid),
      .push_ready(fifo_flop_push_ready),
      .push_data (fifo_flop_push_data),
      .pop_valid (fifo_flop_pop_valid),
      .pop_ready (fifo_flop_pop_ready),
      .pop_data  (fifo_flop_pop_data),
      .count     (fifo_flop_count),
      .full      (fifo_flop_full),
      .empty     (fifo_flop_empty)
  );

  bth_fifo #(
      .WIDTH        (72),
      .DEPTH        (40),
      .FLOP_MAX_BITS(0)
  ) u_fifo_ram (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(fifo_ram_push_valid),
      .push_ready(fifo_ram_push_ready),
      .push_data (fifo_ram_push_data),
      .pop_valid (fifo_ram_pop_valid),
      .pop_ready (fifo_ram_pop_ready),
      .pop_data  (fifo_ram_pop_data),
      .count     (fifo_ram_count),
      .full      (fifo_ram_full),
      .empty     (fifo_ram_empty)
  );

  bth_fifo #(
      .WIDTH(8),
      .DEPTH(1)
  ) u_fifo_one (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(fifo_one_push_valid),
      .push_ready(fifo_one_push_ready),
      .push_data (fifo_one_push_data),
      .pop_valid (fifo_one_pop_valid),
      .pop_ready (fifo_one_pop_ready),
      .pop_data  (fifo_one_pop_data),
      .count     (fifo_one_count),
      .full      (fifo_one_full),
      .empty     (fifo_one_empty)
  );

  bth_fifo #(
      .WIDTH        (8),
      .DEPTH        (2),
      .FLOP_MAX_BITS(0)
  ) u_fifo_two (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(fifo_two_push_valid),
      .push_ready(fifo_two_push_ready),
      .push_data (fifo_two_push_data),
      .pop_valid (fifo_two_pop_valid),
      .pop_ready (fifo_two_pop_ready),
      .pop_data  (fifo_two_pop_data),
      .count     (fifo_two_count),
      .full      (fifo_two_full),
      .empty     (fifo_two_empty)
  );

  bth_rr_arb #(
      .N(5)
  ) u_arb5 (
      .clk    (clk),
      .rst_n  (rst_n),
      .request(arb5_request),
      .advance(arb5_advance),
      .grant  (arb5_grant)
  );

  bth_rr_arb #(
      .N(8)
  ) u_arb8 (
      .clk    (clk),
      .rst_n  (rst_n),
      .request(arb8_request),
      .advance(arb8_advance),
      .grant  (arb8_grant)
  );

  bth_ram_sp #(
      .DEPTH(48),
      .WIDTH(40)
  ) u_sp_flop (
      .clk         (clk),
      .enable      (sp_flop_enable),
      .write_enable(sp_flop_write_enable),
      .address     (sp_flop_address),
      .write_data  (sp_flop_write_data),
      .read_data   (sp_flop_read_data)
  );

  bth_ram_sp #(
      .DEPTH(512),
      .WIDTH(512)
  ) u_sp_macro (
      .clk         (clk),
      .enable      (sp_macro_enable),
      .write_enable(sp_macro_write_enable),
      .address     (sp_macro_address),
      .write_data  (sp_macro_write_data),
      .read_data   (sp_macro_read_data)
  );

  bth_ram_1r1w #(
      .DEPTH(32),
      .WIDTH(24)
  ) u_rf_flop (
      .clk          (clk),
      .read_enable  (rf_flop_read_enable),
      .read_address (rf_flop_read_address),
      .read_data    (rf_flop_read_data),
      .write_enable (rf_flop_write_enable),
      .write_address(rf_flop_write_address),
      .write_data   (rf_flop_write_data),
      .write_mask   (rf_flop_write_mask)
  );

  bth_ram_1r1w #(
      .DEPTH(64),
      .WIDTH(320)
  ) u_rf_macro (
      .clk          (clk),
      .read_enable  (rf_macro_read_enable),
      .read_address (rf_macro_read_address),
      .read_data    (rf_macro_read_data),
      .write_enable (rf_macro_write_enable),
      .write_address(rf_macro_write_address),
      .write_data   (rf_macro_write_data),
      .write_mask   (rf_macro_write_mask)
  );

  bth_ram_1r1w #(
      .DEPTH(200),
      .WIDTH(100)
  ) u_rf_rows (
      .clk          (clk),
      .read_enable  (rf_rows_read_enable),
      .read_address (rf_rows_read_address),
      .read_data    (rf_rows_read_data),
      .write_enable (rf_rows_write_enable),
      .write_address(rf_rows_write_address),
      .write_data   (rf_rows_write_data),
      .write_mask   (rf_rows_write_mask)
  );

  bth_ffs #(
      .N(128)
  ) u_ffs128 (
      .vector(ffs128_vector),
      .index (ffs128_index),
      .found (ffs128_found)
  );

  bth_ffs #(
      .N(5)
  ) u_ffs5 (
      .vector(ffs5_vector),
      .index (ffs5_index),
      .found (ffs5_found)
  );

  bth_reset_sync #(
      .STAGES(2)
  ) u_sync2 (
      .clk       (clk),
      .rst_n     (sync_rst_n),
      .rst_sync_n(sync2_rst_n)
  );

  bth_reset_sync #(
      .STAGES(3)
  ) u_sync3 (
      .clk       (clk),
      .rst_n     (sync_rst_n),
      .rst_sync_n(sync3_rst_n)
  );

endmodule
