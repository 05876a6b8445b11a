// Single-port RAM with a one-cycle synchronous read. Arrays up to
// FLOP_MAX_BITS are flops, and larger ones are tiled in depth and width out of
// ASAP7 single-port macros picked by footprint, with the read row picked by a
// registered depth select. read_data is valid only in the cycle after a read
// (enable without write_enable), and the storage is never reset.
module bth_ram_sp #(
    parameter int DEPTH = 512,
    parameter int WIDTH = 64,
    parameter int FLOP_MAX_BITS = 4096,
    localparam int ADDRESS_WIDTH = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic                     clk,
    input  logic                     enable,
    input  logic                     write_enable,
    input  logic [ADDRESS_WIDTH-1:0] address,
    input  logic [        WIDTH-1:0] write_data,
    output logic [        WIDTH-1:0] read_data
);

  // Macro table
  localparam int RAM7_256X256 = 0;
  localparam int RAM7_64X256 = 1;
  localparam int RAM_256X128 = 2;
  localparam int RAM_256X64 = 3;
  localparam int RAM7_128X64 = 4;
  localparam int MACRO_COUNT = 5;

  // Footprints are the LEF sizes in units of 10 nm. We add the 2 um placement
  // halo on each side, so a small macro pays for its halo when compared.
  localparam longint MACRO_HALO = 200;

  function automatic int macro_depth(int macro);
    case (macro)
      RAM7_256X256: return 256;
      RAM7_64X256:  return 64;
      RAM_256X128:  return 256;
      RAM_256X64:   return 256;
      default:      return 128;
    endcase
  endfunction

  function automatic int macro_width(int macro);
    case (macro)
      RAM7_256X256: return 256;
      RAM7_64X256:  return 256;
      RAM_256X128:  return 128;
      default:      return 64;
    endcase
  endfunction

  function automatic longint macro_footprint(int macro);
    longint size_x;
    longint size_y;
    case (macro)
      RAM7_256X256: begin
        size_x = 3325;
        size_y = 8400;
      end
      RAM7_64X256: begin
        size_x = 3325;
        size_y = 4680;
      end
      RAM_256X128: begin
        size_x = 1672;
        size_y = 8400;
      end
      RAM_256X64: begin
        size_x = 1672;
        size_y = 4200;
      end
      default: begin
        size_x = 1672;
        size_y = 2160;
      end
    endcase
    return (size_x + 2 * MACRO_HALO) * (size_y + 2 * MACRO_HALO);
  endfunction

  // Smallest total footprint wins, then the fewer tiles
  function automatic int pick_macro(int depth, int width);
    int     best_macro = 0;
    int     best_tiles = 0;
    longint best_cost = 0;
    for (int macro = 0; macro < MACRO_COUNT; macro++) begin
      int     rows = (depth + macro_depth(macro) - 1) / macro_depth(macro);
      int     columns = (width + macro_width(macro) - 1) / macro_width(macro);
      longint cost = longint'(rows * columns) * macro_footprint(macro);
      if (macro == 0 || cost < best_cost || (cost == best_cost && rows * columns < best_tiles)) begin
        best_macro = macro;
        best_tiles = rows * columns;
        best_cost  = cost;
      end
    end
    return best_macro;
  endfunction

  localparam bit USE_FLOPS = DEPTH * WIDTH <= FLOP_MAX_BITS;
  localparam int MACRO = pick_macro(DEPTH, WIDTH);
  localparam int TILE_DEPTH = macro_depth(MACRO);
  localparam int TILE_WIDTH = macro_width(MACRO);
  localparam int TILE_ADDRESS_WIDTH = $clog2(TILE_DEPTH);
  localparam int ROWS = (DEPTH + TILE_DEPTH - 1) / TILE_DEPTH;
  localparam int COLUMNS = (WIDTH + TILE_WIDTH - 1) / TILE_WIDTH;
  localparam int ROW_WIDTH = (ROWS > 1) ? $clog2(ROWS) : 1;
  localparam int PADDED_WIDTH = COLUMNS * TILE_WIDTH;

  if (USE_FLOPS) begin : g_flop
    logic [WIDTH-1:0] storage_q[DEPTH];
    logic [WIDTH-1:0] read_data_q;

    always_ff @(posedge clk) begin
      if (enable && write_enable) begin
        storage_q[address] <= write_data;
      end
    end

    always_ff @(posedge clk) begin
      if (enable && !write_enable) begin
        read_data_q <= storage_q[address];
      end
    end

    assign read_data = read_data_q;

  end else begin : g_macro
    logic [TILE_ADDRESS_WIDTH-1:0] tile_address;
    logic [         ROW_WIDTH-1:0] row_select;
    logic [              ROWS-1:0] row_enable;
    logic [      PADDED_WIDTH-1:0] padded_write_data;
    logic [      PADDED_WIDTH-1:0] row_read_data     [ROWS];

    // Address split
    assign tile_address = TILE_ADDRESS_WIDTH'(address);
    assign padded_write_data = PADDED_WIDTH'(write_data);

    // Row select is the address above the tile, and constant for one row
    if (ROWS > 1) begin : g_row_address
      assign row_select = ROW_WIDTH'(address >> TILE_ADDRESS_WIDTH);
    end else begin : g_one_row
      assign row_select = '0;
    end

    // Macro tiles
    for (genvar row = 0; row < ROWS; row++) begin : g_row
      assign row_enable[row] = enable && (row_select == ROW_WIDTH'(row));

      for (genvar column = 0; column < COLUMNS; column++) begin : g_column
        if (MACRO == RAM7_256X256) begin : g_ram7_256x256
          fakeram7_256x256 u_macro (
              .clk    (clk),
              .ce_in  (row_enable[row]),
              .we_in  (write_enable),
              .addr_in(tile_address),
              .wd_in  (padded_write_data[column*TILE_WIDTH+:TILE_WIDTH]),
              .rd_out (row_read_data[row][column*TILE_WIDTH+:TILE_WIDTH])
          );
        end else if (MACRO == RAM7_64X256) begin : g_ram7_64x256
          fakeram7_64x256 u_macro (
              .clk    (clk),
              .ce_in  (row_enable[row]),
              .we_in  (write_enable),
              .addr_in(tile_address),
              .wd_in  (padded_write_data[column*TILE_WIDTH+:TILE_WIDTH]),
              .rd_out (row_read_data[row][column*TILE_WIDTH+:TILE_WIDTH])
          );
        end else if (MACRO == RAM_256X128) begin : g_ram_256x128
          fakeram_256x128 u_macro (
              .clk    (clk),
              .ce_in  (row_enable[row]),
              .we_in  (write_enable),
              .addr_in(tile_address),
              .wd_in  (padded_write_data[column*TILE_WIDTH+:TILE_WIDTH]),
              .rd_out (row_read_data[row][column*TILE_WIDTH+:TILE_WIDTH])
          );
        end else if (MACRO == RAM_256X64) begin : g_ram_256x64
          fakeram_256x64 u_macro (
              .clk    (clk),
              .ce_in  (row_enable[row]),
              .we_in  (write_enable),
              .addr_in(tile_address),
              .wd_in  (padded_write_data[column*TILE_WIDTH+:TILE_WIDTH]),
              .rd_out (row_read_data[row][column*TILE_WIDTH+:TILE_WIDTH])
          );
        end else if (MACRO == RAM7_128X64) begin : g_ram7_128x64
          fakeram7_128x64 u_macro (
              .clk    (clk),
              .ce_in  (row_enable[row]),
              .we_in  (write_enable),
              .addr_in(tile_address),
              .wd_in  (padded_write_data[column*TILE_WIDTH+:TILE_WIDTH]),
              .rd_out (row_read_data[row][column*TILE_WIDTH+:TILE_WIDTH])
          );
        end
      end

      // Padding bits of the last column are written as zero and never read
      if (PADDED_WIDTH > WIDTH) begin : g_padding
        logic unused_padding;
        assign unused_padding = ^row_read_data[row][PADDED_WIDTH-1:WIDTH];
      end
    end

    // Read row select
    if (ROWS > 1) begin : g_row_mux
      logic [ROW_WIDTH-1:0] row_select_q;

      always_ff @(posedge clk) begin
        if (enable && !write_enable) begin
          row_select_q <= row_select;
        end
      end

      assign read_data = row_read_data[row_select_q][WIDTH-1:0];
    end else begin : g_single_row
      assign read_data = row_read_data[0][WIDTH-1:0];
    end
  end

endmodule
