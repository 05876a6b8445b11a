// Simulation model of the ASAP7 fakeram7_256x256 macro
module fakeram7_256x256 (
    input  logic         clk,
    output logic [255:0] rd_out,
    input  logic         we_in,
    input  logic         ce_in,
    input  logic [  7:0] addr_in,
    input  logic [255:0] wd_in
);

  logic [255:0] storage[256];

  always_ff @(posedge clk) begin
    if (ce_in && we_in) begin
      storage[addr_in] <= wd_in;
    end
  end

  // Output is unknown after a write or an idle cycle, so a stale read shows up
  always_ff @(posedge clk) begin
    if (ce_in && !we_in) begin
      rd_out <= storage[addr_in];
    end else begin
      rd_out <= 'x;
    end
  end

endmodule
