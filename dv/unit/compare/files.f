rtl/hlsc_pkg.sv
rtl/hlsc_cfg_if.sv
rtl/hlsc_rcv_if.sv
rtl/hlsc_time_if.sv
rtl/hlsc_head_if.sv
rtl/hlsc_wchk_if.sv
rtl/hlsc_verify_if.sv
rtl/hlsc_fault_if.sv
rtl/hlsc_fence_if.sv
rtl/hlsc_compare.sv
rtl/chk/hlsc_compare_chk.sv
rtl/chk/hlsc_compare_bind.sv
dv/unit/compare/compare_tb_pkg.sv
dv/unit/compare/tb_compare.sv
