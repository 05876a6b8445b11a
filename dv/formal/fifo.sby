# bth_fifo at three entries of two bits, as flops and with the RAM body
[tasks]
flop
ram

[options]
mode prove

[engines]
abc pdr

[script]
flop: read_slang -G WIDTH=2 -G DEPTH=3 -G FLOP_MAX_BITS=4096 -G POP_LATENCY=0 bth_ram_1r1w.sv fakeregfile_32x46.sv bth_fifo.sv formal_queue_track.sv formal_fifo.sv --top formal_fifo
ram: read_slang -G WIDTH=2 -G DEPTH=3 -G FLOP_MAX_BITS=4 -G POP_LATENCY=1 bth_ram_1r1w.sv fakeregfile_32x46.sv bth_fifo.sv formal_queue_track.sv formal_fifo.sv --top formal_fifo
prep -top formal_fifo
setundef -anyseq

[files]
../../rtl/common/bth_ram_1r1w.sv
../../rtl/common/macro_models/fakeregfile_32x46.sv
../../rtl/common/bth_fifo.sv
formal_queue_track.sv
formal_fifo.sv
