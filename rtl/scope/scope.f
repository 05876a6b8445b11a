rtl/scope/bth_scope_pkg.sv
rtl/scope/bth_scope_counter.sv
rtl/scope/bth_scope_slots.sv
rtl/scope/bth_scope_release.sv
rtl/scope/bth_scope_range.sv
rtl/scope/bth_scope_acquire.sv
rtl/scope/bth_scope.sv
