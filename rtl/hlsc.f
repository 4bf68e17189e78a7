rtl/hlsc_pkg.sv
rtl/hlsc_rec_if.sv
rtl/hlsc_head_if.sv
rtl/hlsc_verify_if.sv
rtl/hlsc_fault_if.sv
rtl/hlsc_wchk_if.sv
rtl/hlsc_sbw_if.sv
rtl/hlsc_merge_if.sv
rtl/hlsc_rd_if.sv
rtl/hlsc_lead_rd_if.sv
rtl/hlsc_wr_if.sv
rtl/hlsc_axi_if.sv
rtl/hlsc_mem_if.sv
rtl/hlsc_lq_if.sv
rtl/hlsc_cfg_if.sv
rtl/hlsc_time_if.sv
rtl/hlsc_rcv_if.sv
rtl/hlsc_fence_if.sv
rtl/hlsc_shadow_if.sv
rtl/hlsc_fm_if.sv
rtl/hlsc_werr_if.sv
rtl/hlsc_ctl_if.sv
rtl/hlsc_evt_if.sv
rtl/hlsc_trail_rd_if.sv
rtl/hlsc_ram_1r1w.sv
rtl/hlsc_sync.sv
rtl/hlsc_trace_in.sv
rtl/hlsc_rec_fifo.sv
rtl/hlsc_compare.sv
rtl/hlsc_checkpoint.sv
rtl/hlsc_store_buf_merge.sv
rtl/hlsc_store_buf.sv
rtl/hlsc_axi_mux_skid.sv
rtl/hlsc_axi_mux.sv
rtl/hlsc_lead_port_region.sv
rtl/hlsc_wr_capture.sv
rtl/hlsc_lead_port_rd.sv
rtl/hlsc_lead_port_wr.sv
rtl/hlsc_lead_port.sv
rtl/hlsc_load_repl_skid.sv
rtl/hlsc_load_repl_queue.sv
rtl/hlsc_load_repl_log.sv
rtl/hlsc_load_repl_wr.sv
rtl/hlsc_load_repl.sv
rtl/hlsc_irq_log.sv
rtl/hlsc_lead_pace.sv
rtl/hlsc_irq_sync.sv
rtl/hlsc_recovery.sv
rtl/hlsc_fault_mgr.sv
rtl/hlsc_regs.sv
rtl/hlsc_top.sv
