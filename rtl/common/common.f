rtl/common/bth_reset_sync.sv
rtl/common/bth_ffs.sv
rtl/common/bth_rr_arb.sv
rtl/common/bth_ram_sp.sv
rtl/common/bth_ram_1r1w.sv
rtl/common/bth_ram_queue.sv
rtl/common/bth_fifo.sv
rtl/common/bth_skid.sv
