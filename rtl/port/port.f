rtl/port/bth_port_pkg.sv
rtl/port/bth_port_slots.sv
rtl/port/bth_port_queue.sv
rtl/port/bth_port_rd_req.sv
rtl/port/bth_port_wr_req.sv
rtl/port/bth_port_order.sv
rtl/port/bth_port_rd_order.sv
rtl/port/bth_port_wr_order.sv
rtl/port/bth_port.sv
