rtl/hlsc_pkg.sv
rtl/hlsc_cfg_if.sv
rtl/hlsc_rcv_if.sv
rtl/hlsc_rec_if.sv
rtl/hlsc_head_if.sv
rtl/hlsc_ram_1r1w.sv
rtl/hlsc_rec_fifo.sv
rtl/chk/hlsc_ram_1r1w_chk.sv
rtl/chk/hlsc_rec_fifo_chk.sv
rtl/chk/hlsc_ram_1r1w_bind.sv
rtl/chk/hlsc_rec_fifo_bind.sv
rtl/chk/hlsc_rec_fifo_proof_chk.sv
rtl/chk/hlsc_rec_fifo_proof_bind.sv
dv/unit/rec_fifo/tb_rec_fifo.sv
