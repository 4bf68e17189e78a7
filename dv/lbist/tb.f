-f rtl/lbist/hlsc_lbist.f
-f rtl/lbist/hlsc_lbist_chk.f
+incdir+dv/tests/cases
+incdir+dv/lbist/tb
dv/lbist/tb/hlsc_lbist_tb_pkg.sv
dv/lbist/tb/hlsc_lbist_tb_cut.sv
dv/lbist/tb/hlsc_lbist_tb_cut_mon.sv
dv/lbist/tb/hlsc_lbist_tb_tester.sv
dv/lbist/tb/hlsc_lbist_tb_cover.sv
dv/lbist/tb/hlsc_lbist_tb_top.sv
dv/lbist/tb/hlsc_lbist_tb_small.sv
dv/lbist/model/hlsc_lbist_ref.c
