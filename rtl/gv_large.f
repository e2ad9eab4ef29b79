// Gavotte-CC large build sources
-GBUILD=1
gv_pkg.sv
gv_ram_1r1w.sv
gv_ram_1rw.sv
gv_fifo.sv
gv_timebase.sv
gv_regs.sv
gv_cmd.sv
gv_rx_intake.sv
gv_np.sv
gv_alpha_decay.sv
gv_catchup.sv
gv_rp_cut.sv
gv_timer_recip.sv
gv_ctx_wb.sv
gv_ctx_miss.sv
gv_order_queue.sv
