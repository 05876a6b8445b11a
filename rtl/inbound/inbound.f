rtl/inbound/bth_inbound.sv
