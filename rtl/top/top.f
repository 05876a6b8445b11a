rtl/top/bth_top.sv
