rtl/hlsc_pkg.sv
-f dv/core.f
dv/core/hlsc_tb_core_selftest.sv
