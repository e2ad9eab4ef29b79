// Gavotte-CC large build sources
-GBUILD=1
gv_pkg.sv
gv_arith_pkg.sv
gv_reset_tree.sv
gv_cache_pkg.sv
gv_ram_1r1w.sv
gv_ram_1rw.sv
gv_fifo.sv
gv_timebase.sv
gv_reg_pkg.sv
gv_reg_counters.sv
gv_reg_sweep_rule.sv
gv_reg_rules.sv
gv_reg_map.sv
gv_regs.sv
gv_cmd.sv
gv_rx_intake.sv
gv_np.sv
gv_alpha_decay.sv
gv_catchup.sv
gv_cut_queue.sv
gv_cut_path.sv
gv_cut_link.sv
gv_rp_cut.sv
gv_timer_recip.sv
gv_cfg_apply.sv
gv_ctx_tags.sv
gv_ctx_ram.sv
gv_ctx_arrays.sv
gv_ctx_hazard.sv
gv_ctx_order.sv
gv_ctx_dispatch.sv
gv_bank_sched.sv
gv_lane_f.sv
gv_db_stages.sv
gv_lane_t_light.sv
gv_byte_step.sv
gv_issue_window.sv
gv_lane_t.sv
gv_main_slot.sv
gv_park_arb.sv
gv_miss_pkg.sv
gv_miss_table.sv
gv_miss_read.sv
gv_ctx_wb.sv
gv_ctx_miss.sv
gv_order_alloc.sv
gv_order_lists.sv
gv_order_pick.sv
gv_order_stream.sv
gv_order_queue.sv
gv_ctx_cache.sv
gv_allowance.sv
gv_pacer.sv
gv_node_pool.sv
gv_slot_lists.sv
gv_ready_lists.sv
gv_wheel_cursor.sv
gv_wheel_cascade.sv
gv_tombstones.sv
gv_wheel_levels.sv
gv_wheel.sv
gv_tc_arb.sv
gv_scheduler.sv
gv_sweeper.sv
gv_cnt_sources.sv
gv_top.sv
