// Simulation model of the ASAP7 fakeregfile_128x64 macro
module fakeregfile_128x64 (
    input  logic        rclk,
    input  logic        wclk,
    output logic [63:0] rdata_out,
    input  logic        wen_in,
    input  logic        ren_in,
    input  logic [ 6:0] raddr_in,
    input  logic [ 6:0] waddr_in,
    input  logic [63:0] wdata_in,
    input  logic [63:0] wmask_in
);

  logic [63:0] storage[128];

  // A set mask bit writes that data bit
  always_ff @(posedge wclk) begin
    if (wen_in) begin
      storage[waddr_in] <= (storage[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

  // Output is unknown after an idle cycle, so a stale read shows up
  always_ff @(posedge rclk) begin
    if (ren_in) begin
      rdata_out <= storage[raddr_in];
    end else begin
      rdata_out <= 'x;
    end
  end

endmodule
