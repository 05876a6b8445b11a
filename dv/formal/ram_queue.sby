# bth_ram_queue at four entries of two bits, in flops and in a macro
[tasks]
flop
macro

[options]
mode prove

[engines]
abc pdr

[script]
flop: read_slang -G FLOP_MAX_BITS=4096 -G POP_LATENCY=1 bth_ram_1r1w.sv fakeregfile_32x46.sv bth_ram_queue.sv formal_queue_track.sv formal_ram_queue.sv --top formal_ram_queue
macro: read_slang -G FLOP_MAX_BITS=4 -G POP_LATENCY=1 bth_ram_1r1w.sv fakeregfile_32x46.sv bth_ram_queue.sv formal_queue_track.sv formal_ram_queue.sv --top formal_ram_queue
prep -top formal_ram_queue
setundef -anyseq

[files]
../../rtl/common/bth_ram_1r1w.sv
../../rtl/common/macro_models/fakeregfile_32x46.sv
../../rtl/common/bth_ram_queue.sv
formal_queue_track.sv
formal_ram_queue.sv
