rtl/common/bth_pkg.sv
-f rtl/common/common.f
-f rtl/slice/slice.f
-f rtl/port/port.f
-f rtl/link/link.f
-f rtl/xbar/xbar.f
-f rtl/inbound/inbound.f
-f rtl/scope/scope.f
-f rtl/ctrl/ctrl.f
-f rtl/top/top.f
