+incdir+dv/tests/cases
-f rtl/lbist/hlsc_lbist.f
dv/lbist/gate/hlsc_lbist_tb_xreset.sv
