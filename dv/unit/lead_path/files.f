rtl/hlsc_pkg.sv
rtl/hlsc_axi_if.sv
rtl/hlsc_mem_if.sv
rtl/hlsc_cfg_if.sv
rtl/hlsc_ctl_if.sv
rtl/hlsc_fault_if.sv
rtl/hlsc_lq_if.sv
rtl/hlsc_trail_rd_if.sv
rtl/hlsc_merge_if.sv
rtl/hlsc_rcv_if.sv
rtl/hlsc_rd_if.sv
rtl/hlsc_lead_rd_if.sv
rtl/hlsc_rec_if.sv
rtl/hlsc_sbw_if.sv
rtl/hlsc_verify_if.sv
rtl/hlsc_wr_if.sv
rtl/hlsc_ram_1r1w.sv
rtl/hlsc_lead_port_region.sv
rtl/hlsc_wr_capture.sv
rtl/hlsc_lead_port_wr.sv
rtl/hlsc_lead_port_rd.sv
rtl/hlsc_lead_port.sv
rtl/hlsc_load_repl_skid.sv
rtl/hlsc_load_repl_queue.sv
rtl/hlsc_load_repl_log.sv
rtl/hlsc_load_repl_wr.sv
rtl/hlsc_load_repl.sv
rtl/hlsc_axi_mux_skid.sv
rtl/hlsc_axi_mux.sv
rtl/chk/hlsc_wr_capture_chk.sv
rtl/chk/hlsc_wr_capture_bind.sv
rtl/chk/hlsc_lead_port_chk.sv
rtl/chk/hlsc_lead_port_bind.sv
rtl/chk/hlsc_load_repl_chk.sv
rtl/chk/hlsc_load_repl_bind.sv
rtl/chk/hlsc_load_repl_queue_proof_chk.sv
rtl/chk/hlsc_load_repl_queue_proof_bind.sv
rtl/chk/hlsc_load_repl_log_proof_chk.sv
rtl/chk/hlsc_load_repl_log_proof_bind.sv
rtl/chk/hlsc_axi_mux_chk.sv
rtl/chk/hlsc_axi_mux_bind.sv
rtl/chk/hlsc_ram_1r1w_chk.sv
rtl/chk/hlsc_ram_1r1w_bind.sv
dv/unit/lead_path/tb_lead_path.sv
