+incdir+dv/tests/cases
-f dv/lbist/gate/cells_asap7.f
dv/lbist/gate/hlsc_lbist_tb_xreset.sv
