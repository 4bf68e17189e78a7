rtl/chk/hlsc_axi_mux_chk.sv
rtl/chk/hlsc_checkpoint_chk.sv
rtl/chk/hlsc_compare_chk.sv
rtl/chk/hlsc_fault_mgr_chk.sv
rtl/chk/hlsc_fault_mgr_proof_chk.sv
rtl/chk/hlsc_irq_log_chk.sv
rtl/chk/hlsc_lead_pace_ref_pkg.sv
rtl/chk/hlsc_lead_pace_chk.sv
rtl/chk/hlsc_irq_sync_chk.sv
rtl/chk/hlsc_irq_sync_proof_chk.sv
rtl/chk/hlsc_lead_port_chk.sv
rtl/chk/hlsc_load_repl_chk.sv
rtl/chk/hlsc_load_repl_queue_proof_chk.sv
rtl/chk/hlsc_ram_1r1w_chk.sv
rtl/chk/hlsc_rec_fifo_chk.sv
rtl/chk/hlsc_rec_fifo_proof_chk.sv
rtl/chk/hlsc_recovery_chk.sv
rtl/chk/hlsc_recovery_proof_chk.sv
rtl/chk/hlsc_regs_chk.sv
rtl/chk/hlsc_store_buf_chk.sv
rtl/chk/hlsc_store_buf_proof_chk.sv
rtl/chk/hlsc_trace_in_chk.sv
rtl/chk/hlsc_wr_capture_chk.sv
rtl/chk/hlsc_axi_mux_bind.sv
rtl/chk/hlsc_checkpoint_bind.sv
rtl/chk/hlsc_compare_bind.sv
rtl/chk/hlsc_fault_mgr_bind.sv
rtl/chk/hlsc_fault_mgr_proof_bind.sv
rtl/chk/hlsc_irq_log_bind.sv
rtl/chk/hlsc_lead_pace_bind.sv
rtl/chk/hlsc_irq_sync_bind.sv
rtl/chk/hlsc_irq_sync_proof_bind.sv
rtl/chk/hlsc_lead_port_bind.sv
rtl/chk/hlsc_load_repl_bind.sv
rtl/chk/hlsc_load_repl_queue_proof_bind.sv
rtl/chk/hlsc_ram_1r1w_bind.sv
rtl/chk/hlsc_rec_fifo_bind.sv
rtl/chk/hlsc_rec_fifo_proof_bind.sv
rtl/chk/hlsc_recovery_bind.sv
rtl/chk/hlsc_recovery_proof_bind.sv
rtl/chk/hlsc_regs_bind.sv
rtl/chk/hlsc_store_buf_bind.sv
rtl/chk/hlsc_store_buf_proof_bind.sv
rtl/chk/hlsc_trace_in_bind.sv
rtl/chk/hlsc_wr_capture_bind.sv
