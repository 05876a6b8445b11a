rtl/common/bth_pkg.sv
-f rtl/common/common.f
