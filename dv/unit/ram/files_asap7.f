syn/asap7/fakeregfile_128x64.sv
syn/asap7/hlsc_ram_1r1w.sv
rtl/chk/hlsc_ram_1r1w_chk.sv
rtl/chk/hlsc_ram_1r1w_bind.sv
dv/unit/ram/tb_ram_lane.sv
dv/unit/ram/tb_ram.sv
