// Power-up contents of the RAM macros for the gate-level run. Each model's
// rows are filled with random values on the run's seed, as a real macro
// powers up, so that logic which reads a row before its first write sees a
// value and not x.

`define BTH_GLS_FILL(MACRO, WIDTH, DEPTH)                                       \
  module bth_gls_fill_``MACRO;                                                  \
    initial begin                                                               \
      for (int row = 0; row < DEPTH; row++) begin                               \
        for (int bit_index = 0; bit_index < WIDTH; bit_index += 32) begin       \
          MACRO.storage[row][bit_index+:32] = $urandom();                       \
        end                                                                     \
      end                                                                       \
    end                                                                         \
  endmodule                                                                     \
  bind MACRO bth_gls_fill_``MACRO u_power_up ();

`BTH_GLS_FILL(fakeram7_128x64, 64, 128)
`BTH_GLS_FILL(fakeram7_256x256, 256, 256)
`BTH_GLS_FILL(fakeram7_64x256, 256, 64)
`BTH_GLS_FILL(fakeram_256x128, 128, 256)
`BTH_GLS_FILL(fakeram_256x64, 64, 256)
`BTH_GLS_FILL(fakeregfile_64x64, 64, 64)
`BTH_GLS_FILL(fakeregfile_32x46, 46, 32)
