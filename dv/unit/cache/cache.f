// Context cache unit sources
../../../rtl/gv_pkg.sv
../../../rtl/gv_arith_pkg.sv
../../../rtl/gv_cache_pkg.sv
../../../rtl/gv_ram_1r1w.sv
../../../rtl/gv_ram_1rw.sv
../../../rtl/gv_fifo.sv
../../../rtl/gv_allowance.sv
../../../rtl/gv_alpha_decay.sv
../../../rtl/gv_catchup.sv
../../../rtl/gv_cut_link.sv
../../../rtl/gv_rp_cut.sv
../../../rtl/gv_pacer.sv
../../../rtl/gv_miss_pkg.sv
../../../rtl/gv_miss_table.sv
../../../rtl/gv_miss_read.sv
../../../rtl/gv_ctx_wb.sv
../../../rtl/gv_order_alloc.sv
../../../rtl/gv_order_lists.sv
../../../rtl/gv_order_pick.sv
../../../rtl/gv_order_stream.sv
../../../rtl/gv_order_queue.sv
../../../rtl/gv_ctx_miss.sv
../../../rtl/gv_ctx_tags.sv
../../../rtl/gv_ctx_ram.sv
../../../rtl/gv_ctx_arrays.sv
../../../rtl/gv_bank_sched.sv
../../../rtl/gv_park_arb.sv
../../../rtl/gv_ctx_hazard.sv
../../../rtl/gv_ctx_order.sv
../../../rtl/gv_ctx_dispatch.sv
../../../rtl/gv_lane_f.sv
../../../rtl/gv_cut_queue.sv
../../../rtl/gv_cut_path.sv
../../../rtl/gv_byte_step.sv
../../../rtl/gv_issue_window.sv
../../../rtl/gv_lane_t.sv
../../../rtl/gv_main_slot.sv
../../../rtl/gv_db_stages.sv
../../../rtl/gv_lane_t_light.sv
../../../rtl/gv_ctx_cache.sv
