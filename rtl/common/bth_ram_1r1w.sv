// RAM with one read port, one write port and a bit write mask, and a
// one-cycle synchronous read. Arrays up to FLOP_MAX_BITS are flops, and larger
// ones are tiled in depth and width out of ASAP7 register-file macros picked
// by footprint, with the read row picked by a registered depth select.
// read_data is valid only in the cycle after a read, and the storage is never
// reset.
module bth_ram_1r1w #(
    parameter int DEPTH = 128,
    parameter int WIDTH = 64,
    parameter int FLOP_MAX_BITS = 4096,
    localparam int ADDRESS_WIDTH = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic                     clk,
    input  logic                     read_enable,
    input  logic [ADDRESS_WIDTH-1:0] read_address,
    output logic [        WIDTH-1:0] read_data,
    input  logic                     write_enable,
    input  logic [ADDRESS_WIDTH-1:0] write_address,
    input  logic [        WIDTH-1:0] write_data,
    input  logic [        WIDTH-1:0] write_mask
);

  // A read of the address written in the same cycle returns the old contents,
  // in flops and in macros alike, so the user must forward the new data.

  // Macro table
  //
  // fakeregfile_128x64 is left out on purpose. Its own M4 supply straps lie
  // 24 nm from its signal pins, and the router's pin access wires in that gap
  // break M4 spacing, so 128-deep arrays take two rows of the 64x64 instead.
  localparam int REGFILE_64X64 = 0;
  localparam int REGFILE_32X46 = 1;
  localparam int MACRO_COUNT = 2;

  // Footprints are the LEF sizes in units of 10 nm. We add the 2 um placement
  // halo on each side, so a small macro pays for its halo when compared.
  localparam longint MACRO_HALO = 200;

  function automatic int macro_depth(int macro);
    case (macro)
      REGFILE_64X64: return 64;
      default:       return 32;
    endcase
  endfunction

  function automatic int macro_width(int macro);
    case (macro)
      REGFILE_64X64: return 64;
      default:       return 46;
    endcase
  endfunction

  function automatic longint macro_footprint(int macro);
    longint size_x;
    longint size_y;
    case (macro)
      REGFILE_64X64: begin
        size_x = 836;
        size_y = 2800;
      end
      default: begin
        size_x = 608;
        size_y = 1680;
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
      if (write_enable) begin
        storage_q[write_address] <= (storage_q[write_address] & ~write_mask)
            | (write_data & write_mask);
      end
    end

    always_ff @(posedge clk) begin
      if (read_enable) begin
        read_data_q <= storage_q[read_address];
      end
    end

    assign read_data = read_data_q;

  end else begin : g_macro
    logic [TILE_ADDRESS_WIDTH-1:0] tile_read_address;
    logic [TILE_ADDRESS_WIDTH-1:0] tile_write_address;
    logic [         ROW_WIDTH-1:0] read_row;
    logic [         ROW_WIDTH-1:0] write_row;
    logic [              ROWS-1:0] row_read_enable;
    logic [              ROWS-1:0] row_write_enable;
    logic [      PADDED_WIDTH-1:0] padded_write_data;
    logic [      PADDED_WIDTH-1:0] padded_write_mask;
    logic [      PADDED_WIDTH-1:0] row_read_data      [ROWS];

    // Address split
    assign tile_read_address  = TILE_ADDRESS_WIDTH'(read_address);
    assign tile_write_address = TILE_ADDRESS_WIDTH'(write_address);
    assign padded_write_data  = PADDED_WIDTH'(write_data);
    assign padded_write_mask  = PADDED_WIDTH'(write_mask);

    // Row select is the address above the tile, and constant for one row
    if (ROWS > 1) begin : g_row_address
      assign read_row  = ROW_WIDTH'(read_address >> TILE_ADDRESS_WIDTH);
      assign write_row = ROW_WIDTH'(write_address >> TILE_ADDRESS_WIDTH);
    end else begin : g_one_row
      assign read_row  = '0;
      assign write_row = '0;
    end

    // Macro tiles
    for (genvar row = 0; row < ROWS; row++) begin : g_row
      assign row_read_enable[row]  = read_enable && (read_row == ROW_WIDTH'(row));
      assign row_write_enable[row] = write_enable && (write_row == ROW_WIDTH'(row));

      for (genvar column = 0; column < COLUMNS; column++) begin : g_column
        if (MACRO == REGFILE_64X64) begin : g_regfile_64x64
          fakeregfile_64x64 u_macro (
              .rclk     (clk),
              .wclk     (clk),
              .rdata_out(row_read_data[row][column*TILE_WIDTH+:TILE_WIDTH]),
              .wen_in   (row_write_enable[row]),
              .ren_in   (row_read_enable[row]),
              .raddr_in (tile_read_address),
              .waddr_in (tile_write_address),
              .wdata_in (padded_write_data[column*TILE_WIDTH+:TILE_WIDTH]),
              .wmask_in (padded_write_mask[column*TILE_WIDTH+:TILE_WIDTH])
          );
        end else if (MACRO == REGFILE_32X46) begin : g_regfile_32x46
          fakeregfile_32x46 u_macro (
              .rclk     (clk),
              .wclk     (clk),
              .rdata_out(row_read_data[row][column*TILE_WIDTH+:TILE_WIDTH]),
              .wen_in   (row_write_enable[row]),
              .ren_in   (row_read_enable[row]),
              .raddr_in (tile_read_address),
              .waddr_in (tile_write_address),
              .wdata_in (padded_write_data[column*TILE_WIDTH+:TILE_WIDTH]),
              .wmask_in (padded_write_mask[column*TILE_WIDTH+:TILE_WIDTH])
          );
        end
      end

      // Padding bits of the last column are masked off and never read
      if (PADDED_WIDTH > WIDTH) begin : g_padding
        logic unused_padding;
        assign unused_padding = ^row_read_data[row][PADDED_WIDTH-1:WIDTH];
      end
    end

    // Read row select
    if (ROWS > 1) begin : g_row_mux
      logic [ROW_WIDTH-1:0] read_row_q;

      always_ff @(posedge clk) begin
        if (read_enable) begin
          read_row_q <= read_row;
        end
      end

      // We select each tile column on its own, so that a column whose data
      // nobody reads loses its macros in synthesis and in the equivalence
      // reference alike, as it does with one row.
      for (genvar column = 0; column < COLUMNS; column++) begin : g_column_select
        localparam int COLUMN_LOW = column * TILE_WIDTH;
        localparam int COLUMN_BITS = (WIDTH - COLUMN_LOW < TILE_WIDTH) ? WIDTH - COLUMN_LOW : TILE_WIDTH;
        logic [COLUMN_BITS-1:0] column_read_data[ROWS];

        for (genvar row = 0; row < ROWS; row++) begin : g_row_data
          assign column_read_data[row] = row_read_data[row][COLUMN_LOW+:COLUMN_BITS];
        end

        assign read_data[COLUMN_LOW+:COLUMN_BITS] = column_read_data[read_row_q];
      end
    end else begin : g_single_row
      assign read_data = row_read_data[0][WIDTH-1:0];
    end
  end

endmodule
