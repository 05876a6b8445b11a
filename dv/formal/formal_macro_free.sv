// Register-file macros with their read data left undriven, for proofs that
// read none of their contents: setundef then frees the data in every cycle

module fakeregfile_64x64 (
    input  logic        rclk,
    input  logic        wclk,
    output logic [63:0] rdata_out,
    input  logic        wen_in,
    input  logic        ren_in,
    input  logic [ 5:0] raddr_in,
    input  logic [ 5:0] waddr_in,
    input  logic [63:0] wdata_in,
    input  logic [63:0] wmask_in
);
endmodule

module fakeregfile_32x46 (
    input  logic        rclk,
    input  logic        wclk,
    output logic [45:0] rdata_out,
    input  logic        wen_in,
    input  logic        ren_in,
    input  logic [ 4:0] raddr_in,
    input  logic [ 4:0] waddr_in,
    input  logic [45:0] wdata_in,
    input  logic [45:0] wmask_in
);
endmodule
