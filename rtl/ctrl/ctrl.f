rtl/ctrl/bth_ctrl_pkg.sv
rtl/ctrl/bth_ctrl_err.sv
rtl/ctrl/bth_ctrl.sv
