rtl/hlsc_pkg.sv
rtl/hlsc_axi_if.sv
rtl/hlsc_cfg_if.sv
rtl/hlsc_ctl_if.sv
rtl/hlsc_fault_if.sv
rtl/hlsc_fence_if.sv
rtl/hlsc_fm_if.sv
rtl/hlsc_head_if.sv
rtl/hlsc_lq_if.sv
rtl/hlsc_merge_if.sv
rtl/hlsc_rcv_if.sv
rtl/hlsc_rd_if.sv
rtl/hlsc_rec_if.sv
rtl/hlsc_sbw_if.sv
rtl/hlsc_shadow_if.sv
rtl/hlsc_time_if.sv
rtl/hlsc_verify_if.sv
rtl/hlsc_wchk_if.sv
rtl/hlsc_werr_if.sv
rtl/hlsc_wr_if.sv
rtl/hlsc_store_buf_merge.sv
rtl/hlsc_store_buf.sv
rtl/chk/hlsc_store_buf_chk.sv
rtl/chk/hlsc_store_buf_bind.sv
rtl/chk/hlsc_store_buf_proof_chk.sv
rtl/chk/hlsc_store_buf_proof_bind.sv
dv/unit/store_buf/tb_store_buf.sv
