rtl/xbar/bth_xbar_lreq.sv
rtl/xbar/bth_xbar_fill.sv
rtl/xbar/bth_xbar_req.sv
rtl/xbar/bth_xbar_rsp.sv
