# Mutants

These are deliberate test bugs. Each row is a one-line fault in the RTL that
`run.py` applies to a copy of `rtl/` (never to the product) before it runs the
row's catching test, which must then fail. Rows are drawn by `draw.py` and only
ever appended. A row is removed only when it does not build or its line is gone.

A row is killed when a test of its folder fails, by a model mismatch, a check
that runs out of its cycle budget, or an assertion of the RTL or the testbench.
A build error or a wall-clock time-out is no kill. The status column names the
first failing test, and "run on" is the main commit whose RTL the row was last
run on. A row that survives is either equivalent, with the reason in
`waived.txt`, or a gap in the tests.

| id | unit | file | line | old | new | kind | test | status | run on |
|----|------|------|------|-----|-----|------|------|--------|--------|
| M006 | gv_alpha_decay | rtl/gv_alpha_decay.sv | 271 | `if (start) begin` | `if (!(start)) begin` | control | unit/rp | killed by the assertion in tb_alpha_exhaustive | 220de2e |
| M010 | gv_ctx_wb | rtl/gv_ctx_wb.sv | 146 | `else run_r <= 1'b1;` | `else run_r <= 1'b0;` | data | unit/ctx_miss | killed by test_ctx_miss.test_random_small_cache | 3207e61 |
| M011 | gv_cut_path | rtl/gv_cut_path.sv | 391 | `if (pipe_valid_r[1] && pipe_r[1].cmd) begin` | `if (pipe_valid_r[1] \|\| pipe_r[1].cmd) begin` | control | unit/cache | killed by test_cache.test_command_passes_waiting_cut | 220de2e |
| M020 | gv_bank_sched | rtl/gv_bank_sched.sv | 60 | `assign main_aged  = (main_wait_r >= AGE_W'(MAIN_AGE_LIMIT));` | `assign main_aged  = (main_wait_r > AGE_W'(MAIN_AGE_LIMIT));` | data | unit/bank_sched | killed by test_bank_sched.test_cache_offsets | 220de2e |
| M021 | gv_ram_1rw | rtl/gv_ram_1rw.sv | 107 | `.i_en   (i_en && (row_sel == ROW_W'(row))),` | `.i_en   (i_en \|\| (row_sel == ROW_W'(row))),` | control | unit/gv_ram_1rw | killed by test_ram_1rw_shapes.test_shapes | 995c5e0 |
| M022 | gv_fifo | rtl/gv_fifo.sv | 111 | `assign ram_read = (stored_r != '0) && (buffer_room != '0);` | `assign ram_read = (stored_r != '0) \|\| (buffer_room != '0);` | control | unit/gv_fifo | killed by test_gv_fifo.test_random_pressure | 2878241 |
| M024 | gv_tombstones | rtl/gv_tombstones.sv | 43 | `if (!valid_r[entry]) free_index = INDEX_W'(entry);` | `if (valid_r[entry]) free_index = INDEX_W'(entry);` | control | unit/wheel | killed by test_wheel.test_random_mix | c12def7 |
| M028 | gv_ready_lists | rtl/gv_ready_lists.sv | 294 | `refill_chase_r <= 1'b0;` | `refill_chase_r <= 1'b1;` | data | unit/wheel | equivalent (waived.txt) | c12def7 |
| M030 | gv_node_pool | rtl/gv_node_pool.sv | 67 | `room[tc] = (used_r[tc] < i_cfg.node_quota[tc]);` | `room[tc] = (used_r[tc] <= i_cfg.node_quota[tc]);` | data | unit/wheel | killed by test_wheel.test_quota | c12def7 |
| M031 | gv_miss_table | rtl/gv_miss_table.sv | 154 | `if (alloc_onehot[s]) begin` | `if (!(alloc_onehot[s])) begin` | control | unit/ctx_miss | killed by test_ctx_miss.test_random_small_cache | 3207e61 |
| M032 | gv_bank_sched | rtl/gv_bank_sched.sv | 117 | `\|\| (same_bank && i_req[first].tx_write && i_req[second].tx_write` | `\|\| (same_bank \|\| i_req[first].tx_write && i_req[second].tx_write` | control | unit/bank_sched | killed by test_bank_sched.test_cache_offsets | 220de2e |
| M037 | gv_miss_table | rtl/gv_miss_table.sv | 117 | `if (!i_rst_n) begin` | `if (!(!i_rst_n)) begin` | control | unit/ctx_miss | killed by test_ctx_miss.test_random_small_cache | 3207e61 |
| M041 | gv_regs | rtl/gv_regs.sv | 487 | `cmd_arg_r <= '0;` | `cmd_arg_r <= '1;` | data | tests:test_regs | killed by test_regs.RegResetValues | 57f03b7 |
| M043 | gv_cut_path | rtl/gv_cut_path.sv | 455 | `np_result.line.hold.cut_live = 1'b1;` | `np_result.line.hold.cut_live = 1'b0;` | data | unit/cache | killed by test_cache.test_notification_point | 220de2e |
| M045 | gv_ctx_miss | rtl/gv_ctx_miss.sv | 473 | `captured_write_r <= 1'b0;` | `captured_write_r <= 1'b1;` | data | unit/ctx_miss | equivalent (waived.txt) | 3207e61 |
| M046 | gv_sweeper | rtl/gv_sweeper.sv | 174 | `late_r <= visit_late \|\| pass_late;` | `late_r <= visit_late && pass_late;` | control | unit/sweeper | killed by test_sweeper.test_late | d1d4448 |
| M047 | gv_sweeper | rtl/gv_sweeper.sv | 135 | `wait_r <= wait_r + 1'b1;` | `wait_r <= wait_r - 1'b1;` | data | unit/sweeper | killed by test_sweeper.test_order_and_schedule | d1d4448 |
| M052 | gv_ready_lists | rtl/gv_ready_lists.sv | 586 | `walk_next_pushed_r <= 1'b0;` | `walk_next_pushed_r <= 1'b1;` | control | unit/wheel | killed by test_walk.test_walk_dead_mixed | f97ad3f |
| M053 | gv_ready_lists | rtl/gv_ready_lists.sv | 341 | `spent_r[tc][write_slot] <= 1'b0;` | `spent_r[tc][write_slot] <= 1'b1;` | data | unit/wheel | killed by test_wheel.test_light_load_timing | f97ad3f |
| M054 | gv_tc_arb | rtl/gv_tc_arb.sv | 328 | `if (!i_rst_n) begin` | `if (!(!i_rst_n)) begin` | control | unit/tc_arb | killed by test_tc_arb.test_model_random | 2523c2e |
| M055 | gv_tc_arb | rtl/gv_tc_arb.sv | 155 | `generate_bits[index] = generate_bits[index+span] \|` | `generate_bits[index] = generate_bits[index+span] &` | data | unit/tc_arb | killed by test_tc_arb.test_model_random | 2523c2e |
| M056 | gv_allowance | rtl/gv_allowance.sv | 50 | `partial = add_three(partial.sum, partial.carry, row);` | `partial = add_three(partial.sum, partial.carry, -row);` | control | unit/pacer | killed by test_pacer.test_rate_sweep | 90f5206 |
| M057 | gv_pacer | rtl/gv_pacer.sv | 131 | `if (value[bit_index]) count = SHIFT_W'(19 - bit_index);` | `if (value[bit_index]) count = SHIFT_W'(19 + bit_index);` | control | unit/pacer | killed by test_pacer.test_rate_sweep | e043ad5 |
| M058 | gv_pacer | rtl/gv_pacer.sv | 122 | `sum += RECIP_WIDE_W'(row) << (2 * digit);` | `sum -= RECIP_WIDE_W'(row) << (2 * digit);` | data | unit/pacer | killed by test_pacer.test_rate_sweep | e043ad5 |
| M059 | gv_pacer | rtl/gv_pacer.sv | 211 | `s1_floor_r <= '{tick: i_now.tick - i_cfg.slack, frac: i_now.frac};` | `s1_floor_r <= '{tick: i_now.tick + i_cfg.slack, frac: i_now.frac};` | data | unit/pacer | killed by test_pacer.test_random_operands | e043ad5 |
| M060 | gv_timer_recip | rtl/gv_timer_recip.sv | 56 | `for (int bit_index = TICK_W - 2; bit_index >= 0; bit_index--) begin` | `for (int bit_index = TICK_W - 2; bit_index > 0; bit_index--) begin` | data | unit/rp | killed by test_timer_recip.test_edges_and_sample | e043ad5 |
| M061 | gv_timer_recip | rtl/gv_timer_recip.sv | 91 | `busy_r <= 1'b1;` | `busy_r <= 1'b0;` | control | unit/rp | killed by test_timer_recip.test_after_reset | e043ad5 |
| M062 | gv_wheel_levels | rtl/gv_wheel_levels.sv | 137 | `assign repark_go = !c_valid_r && !repark_empty;` | `assign repark_go = !c_valid_r \|\| !repark_empty;` | control | unit/wheel | killed by test_wheel.test_light_load_timing | 2523c2e |
| M063 | gv_wheel_levels | rtl/gv_wheel_levels.sv | 166 | `x_ahead_r <= ahead_t'(x_due_in[TIME_W-1:SLOT_BITS] - next_period);` | `x_ahead_r <= ahead_t'(x_due_in[TIME_W-1:SLOT_BITS] + next_period);` | data | unit/wheel | killed by test_wheel.test_light_load_timing | 2523c2e |
| M064 | gv_slot_lists | rtl/gv_slot_lists.sv | 135 | `assign take_re = i_take_valid && (bank_of(i_take_slot) == BANK_W'(bank));` | `assign take_re = i_take_valid && (bank_of(i_take_slot) != BANK_W'(bank));` | control | unit/wheel | killed by test_wheel.test_light_load_timing | c12def7 |
| M065 | gv_slot_lists | rtl/gv_slot_lists.sv | 79 | `take_r <= 1'b0;` | `take_r <= 1'b1;` | data | unit/wheel | killed by test_wheel.test_dwrr_shares | c12def7 |
| M066 | gv_wheel_cascade | rtl/gv_wheel_cascade.sv | 145 | `o_move_valid <= 1'b0;` | `o_move_valid <= 1'b1;` | control | unit/wheel | killed by test_wheel.test_light_load_timing | 9731035 |
| M067 | gv_wheel_cursor | rtl/gv_wheel_cursor.sv | 219 | `end else if (issue && !(advance && !link.next_last)) begin` | `end else if (issue && !(advance && link.next_last)) begin` | control | unit/wheel | killed by test_wheel.test_light_load_timing | 2523c2e |
| M068 | gv_wheel | rtl/gv_wheel.sv | 100 | `skid_valid_r[port] <= 1'b1;` | `skid_valid_r[port] <= 1'b0;` | control | unit/wheel | killed by test_wheel.test_light_load_timing | c12def7 |
| M069 | gv_catchup | rtl/gv_catchup.sv | 360 | `assign stage_new = (stage_sum > (COUNT_W + 1)'(TSTAGE_MAX)) ? tstage_t'(TSTAGE_MAX) :` | `assign stage_new = (stage_sum >= (COUNT_W + 1)'(TSTAGE_MAX)) ? tstage_t'(TSTAGE_MAX) :` | control | unit/rp | equivalent (waived.txt) | 86d9cdc |
| M070 | gv_catchup | rtl/gv_catchup.sv | 244 | `s1_age_r <= i_now - i_rp.t_ref;` | `s1_age_r <= i_now + i_rp.t_ref;` | data | unit/rp | killed by test_catchup.test_random | 86d9cdc |
| M071 | gv_byte_step | rtl/gv_byte_step.sv | 74 | `over_twice = {1'b0, count_r.sum} - {1'b0, i_cfg.byte_thresh, 1'b0};` | `over_twice = {1'b0, count_r.sum} + {1'b0, i_cfg.byte_thresh, 1'b0};` | control | unit/rp | killed by test_byte_step.test_random | f3f6e11 |
| M072 | gv_byte_step | rtl/gv_byte_step.sv | 89 | `(i_cfg.byte_thresh - 1'b1);` | `(i_cfg.byte_thresh + 1'b1);` | data | unit/rp | killed by test_byte_step.test_random | f3f6e11 |
| M073 | gv_rp_cut | rtl/gv_rp_cut.sv | 209 | `result.t_stage = '0;` | `result.t_stage = '1;` | data | unit/rp | killed by test_rp_cut.test_reset_build | 220de2e |
| M074 | gv_alpha_decay | rtl/gv_alpha_decay.sv | 435 | `assign ladder_en = ladder_we_r \|\| q4_read;` | `assign ladder_en = ladder_we_r && q4_read;` | control | unit/rp | killed by the assertion in tb_alpha_exhaustive | 220de2e |
| M075 | gv_alpha_decay | rtl/gv_alpha_decay.sv | 243 | `first_nxt = 1'b1;` | `first_nxt = 1'b0;` | data | unit/rp | killed by the assertion in tb_alpha_exhaustive | 220de2e |
| M076 | gv_reg_counters | rtl/gv_reg_counters.sv | 129 | `if (!i_rst_n) begin` | `if (!(!i_rst_n)) begin` | control | unit/reg_counters | killed by test_reg_counters.test_random_traffic | d1d4448 |
| M077 | gv_reg_counters | rtl/gv_reg_counters.sv | 93 | `picked_delta = picked_delta \| delta_r[index];` | `picked_delta = picked_delta & delta_r[index];` | data | unit/reg_counters | killed by test_reg_counters.test_random_traffic | d1d4448 |
| M080 | gv_reg_rules | rtl/gv_reg_rules.sv | 40 | `for (int lane = 0; lane < 3; lane++) begin` | `for (int lane = 0; lane <= 3; lane++) begin` | data | tests:test_regs | equivalent (waived.txt) | aeb9248 |
| M081 | gv_regs | rtl/gv_regs.sv | 447 | `if (i_fatal && !fatal_r) irq_status_nxt[IRQ_FATAL] = 1'b1;` | `if (i_fatal && !fatal_r) irq_status_nxt[IRQ_FATAL] = 1'b0;` | control | tests:test_errors | killed by test_errors.ErrFillResponse | 57f03b7 |
| M083 | gv_reg_rules | rtl/gv_reg_rules.sv | 36 | `assign in_quota   = (i_addr[11:5] == ADDR_NODE_QUOTA[11:5]);` | `assign in_quota   = (i_addr[11:5] != ADDR_NODE_QUOTA[11:5]);` | control | tests:test_regs | killed by test_regs.RegAccess | aeb9248 |
| M084 | gv_reg_rules | rtl/gv_reg_rules.sv | 59 | `o_sweep = 1'b0;` | `o_sweep = 1'b1;` | data | tests:test_regs | killed by test_regs.RegAccess | aeb9248 |
| M140 | gv_reg_sweep_rule | rtl/gv_reg_sweep_rule.sv | 90 | `&& ((sum[LIMIT_SHIFT+1+:SHIFTS] & shift_is) != '0);` | `&& ((sum[LIMIT_SHIFT+1+:SHIFTS] & shift_is) == '0);` | control | unit/reg_sweep_rule | killed by test_reg_sweep_rule.test_edges | aeb9248 |
| M141 | gv_reg_sweep_rule | rtl/gv_reg_sweep_rule.sv | 84 | `assign low_mask   = SUM_W'({shift_above, {LIMIT_SHIFT{1'b1}}});` | `assign low_mask   = SUM_W'({shift_above, {LIMIT_SHIFT{1'b0}}});` | data | unit/reg_sweep_rule | killed by test_reg_sweep_rule.test_edges | aeb9248 |
| M144 | gv_cmd | rtl/gv_cmd.sv | 123 | `if (i_cmd_start) begin` | `if (!(i_cmd_start)) begin` | control | tests:test_cmd | killed by test_cmd.CmdScrub | aeb9248 |
| M145 | gv_cmd | rtl/gv_cmd.sv | 202 | `retry_nxt = retry_r - 1'b1;` | `retry_nxt = retry_r + 1'b1;` | data | tests:test_cmd | killed by the assertion a_retry_step in test_cmd.CmdTombstoneTableFull | 4b3f78c |
| M146 | gv_reg_map | rtl/gv_reg_map.sv | 63 | `assign in_counters = (i_addr[11:8] == ADDR_COUNTERS[11:8]) && (i_addr[7:2] <= CNT_LAST);` | `assign in_counters = (i_addr[11:8] != ADDR_COUNTERS[11:8]) && (i_addr[7:2] <= CNT_LAST);` | control | tests:test_regs | killed by test_regs.RegResetValues | 57f03b7 |
| M147 | gv_reg_map | rtl/gv_reg_map.sv | 240 | `end else if (in_cmd_data) begin` | `end else if (!(in_cmd_data)) begin` | control | tests:test_regs | killed by test_regs.RegResetValues | 57f03b7 |
| M148 | gv_reg_map | rtl/gv_reg_map.sv | 132 | `o_read_only  = 1'b1;` | `o_read_only  = 1'b0;` | data | tests:test_regs | killed by test_regs.RegAccess | 57f03b7 |
| M149 | gv_order_pick | rtl/gv_order_pick.sv | 128 | `assign o_valid = \|group_request;` | `assign o_valid = &group_request;` | control | unit/order_queue | killed by test_order_queue.test_random_light | b69bbe3 |
| M150 | gv_order_lists | rtl/gv_order_lists.sv | 115 | `else if (o_done[s]) go_r[s] <= 1'b0;` | `else if (o_done[s]) go_r[s] <= 1'b1;` | control | unit/order_queue | killed by test_order_queue.test_random_light | b69bbe3 |
| M151 | gv_order_alloc | rtl/gv_order_alloc.sv | 90 | `for (int l = 0; l < LANES; l++) begin` | `for (int l = 0; l <= LANES; l++) begin` | data | unit/order_queue | equivalent (waived.txt) | b69bbe3 |
| M152 | gv_order_pick | rtl/gv_order_pick.sv | 78 | `eligible = '0;` | `eligible = '1;` | data | unit/order_queue | killed by test_order_queue.test_random_light | b69bbe3 |
| M153 | gv_lane_t | rtl/gv_lane_t.sv | 307 | `sweep_ready_r <= window_credit && park_credit && !reserve;` | `sweep_ready_r <= window_credit && park_credit \|\| !reserve;` | control | unit/cache | killed by test_cache.test_visit_at_full_window | 220de2e |
| M154 | gv_lane_t_light | rtl/gv_lane_t_light.sv | 607 | `o_cnt.cache_hit = compare_pass && !compare_r.replay && !compare_r.fill;` | `o_cnt.cache_hit = compare_pass \|\| !compare_r.replay && !compare_r.fill;` | control | unit/cache | killed by test_cache.test_create_read | 220de2e |
| M155 | gv_ctx_dispatch | rtl/gv_ctx_dispatch.sv | 155 | `assign o_scrub_write = (scrub_state_r == SCRUB_WALK) && !i_tags_busy && !i_fatal;` | `assign o_scrub_write = (scrub_state_r == SCRUB_WALK) && !i_tags_busy \|\| !i_fatal;` | control | unit/cache | killed by test_cache.test_create_read | 220de2e |
| M156 | gv_issue_window | rtl/gv_issue_window.sv | 184 | `primary = primary \| (window_r[entry] & {$bits(entry_t){pick_onehot[entry]}});` | `primary = primary \| (window_r[entry] \| {$bits(entry_t){pick_onehot[entry]}});` | data | unit/cache | killed by test_cache.test_transmit_loop | 220de2e |
| M157 | gv_lane_t | rtl/gv_lane_t.sv | 702 | `.i_cpl  (!stage_r[CATCH_STAGE].sweep),` | `.i_cpl  (stage_r[CATCH_STAGE].sweep),` | data | unit/cache | killed by test_cache.test_transmit_loop | 220de2e |
| M158 | gv_rx_intake | rtl/gv_rx_intake.sv | 108 | `cnt_ce_rx_r <= 1'b0;` | `cnt_ce_rx_r <= 1'b1;` | data | unit/rx_intake | killed by test_rx_intake.test_credit_scarce | 995c5e0 |
| M160 | gv_cut_queue | rtl/gv_cut_queue.sv | 417 | `window_r <= '0;` | `window_r <= '1;` | data | unit/cut_queue | killed by test_cut_queue.test_release_beside_push | 220de2e |
| M120 | gv_catchup | rtl/gv_catchup.sv | 336 | `assign s3_a2 = s2_hyper_r ? rate_hai_r : (s2_additive_r ? rate_ai_r : '0);` | `assign s3_a2 = s2_hyper_r ? rate_hai_r : (s2_additive_r ? rate_ai_r : '1);` | control | unit/rp | killed by test_catchup.test_random | 86d9cdc |
| M121 | gv_catchup | rtl/gv_catchup.sv | 153 | `for (int column = 0; column < RATE_W; column++) begin` | `for (int column = 0; column <= RATE_W; column++) begin` | data | unit/rp | equivalent (waived.txt) | 86d9cdc |
| M122 | gv_rp_cut | rtl/gv_rp_cut.sv | 205 | `if (mul_ride_r.op == RP_OP_CUT) begin` | `if (mul_ride_r.op != RP_OP_CUT) begin` | control | unit/rp | killed by test_rp_cut.test_reset_build | 220de2e |
| M123 | gv_alpha_decay | rtl/gv_alpha_decay.sv | 419 | `jump_we_r   <= (state_r == BUILD_WALK) && jump_write;` | `jump_we_r   <= (state_r == BUILD_WALK) \|\| jump_write;` | control | unit/rp | killed by the assertion in tb_alpha_exhaustive | 220de2e |
| M161 | gv_cut_queue | rtl/gv_cut_queue.sv | 443 | `if (window_r[slot].valid && window_r[slot].last) begin` | `if (!(window_r[slot].valid && window_r[slot].last)) begin` | control | unit/cut_queue | killed by test_cut_queue.test_release_beside_push | 220de2e |
| M162 | gv_cut_queue | rtl/gv_cut_queue.sv | 225 | `for (int slot = 0; slot < LOOKAHEAD; slot++) begin` | `for (int slot = 0; slot <= LOOKAHEAD; slot++) begin` | data | unit/cut_queue | killed by test_cut_queue.test_window_order_kept | 220de2e |
| M163 | gv_cut_link | rtl/gv_cut_link.sv | 136 | `if (link.left != '0) begin` | `if (link.left == '0) begin` | control | unit/rp | killed by test_rp_cut.test_reset_build | 220de2e |
| M164 | gv_cut_link | rtl/gv_cut_link.sv | 106 | `for (int span = 1; span < 32; span = span * 2) begin` | `for (int span = 1; span <= 32; span = span * 2) begin` | data | unit/rp | equivalent, see waived.txt | 220de2e |
| M165 | gv_bank_sched | rtl/gv_bank_sched.sv | 239 | `tx_busy[req][bank] = \|(tx_booked[bank] & tx_at[req][SLOTS-1:0]);` | `tx_busy[req][bank] = \|(tx_booked[bank] \| tx_at[req][SLOTS-1:0]);` | control | unit/bank_sched | killed by test_bank_sched.test_cache_offsets | 220de2e |

## Results

The redesign of the miss path, the cache core, the register file, the arrays and the wheel removed
the lines of fifteen rows (M002, M003, M008, M009, M012 to M015, M017 to M019, M025 to M027 and
M029), which left the table under the rules above. `draw.py` then appended M031 to M045 over the same
units. `run.py` finds a row by its old text: at the recorded line if it still reads so, or else at
the one line of the file with exactly that text. When several lines share the text (M037, M039,
M040, M044 and M045), the row's rank among them in the file at its run-on commit picks the line, as
long as the count of such lines has not changed. When the count has changed, the recorded line is
carried through the diff from the run-on commit, and the row is found if the line it lands on
still reads the old text. M037 needed this after a reset block was added above it in
`gv_ctx_miss.sv`. `run.py --relocate` brings the line numbers of moved rows up to date.

Every row was run on main 2878241 with `python3 dv/mutants/run.py --all --jobs 2`, seed 1. All rows
are killed except the three equivalent ones (M016, M028, M045), whose reasons are in `waived.txt`.
`run.py` skips a row of `waived.txt` unless the row is named on its command line.

The lanes, the miss unit, the write-back buffer, the cut path and the bank scheduler changed after
that run. Their thirteen rows (M010, M011, M016, M020, M031 to M033, M035, M037, M038, M040, M043
and M045) were moved to their new lines and run again on main c1c767a, seed 1, with the
equivalent rows named so that they ran too. The eleven other rows were killed by the same tests as
before, and M016 and M045 survived as equivalent. The files of the other units have not changed
since 2878241, so their rows were not run again.

Two rows did not build and were removed under the rules above. M023 (`shape <= SHAPES` in
`best_shape` of `gv_ram_1rw.sv`) reads `SHAPE[14]`, past the end of the shape table, so
`best_shape` is no longer a constant function and every macro build fails to elaborate. The flop
form never calls it. M042 (`APB_IDLE = 1'b1` in `gv_regs.sv`) gives both states of `apb_state_e`
the same value, which Verilator rejects.

The sweeper, the class arbiter, the wheel, the ready lists and the register file changed next.
The rows of the register file and the ready lists were moved to their new lines and run on main
f97ad3f, seed 1. The compare of M034 was
rewritten to read `cmd_op` where it read `merged[2:0]`, so the row now puts the same `<` to `<=`
fault on the new line, and `test_regs.RegStatic` still kills it. M001, M004, M039, M041 and M044
were killed by the same tests as before, and M028 survived as equivalent.

Before that run `gv_sweeper`, `gv_tc_arb` and `gv_wheel` had no rows, and `gv_ready_lists` only the
equivalent M028. Two rows were drawn for each with `draw.py --count 2 --units <unit>`, seed 1
(M046 to M053), and six of them were killed at once. M052 falls in the walker of paused classes
and is killed by `test_walk`. Two rows survived that run:

* M049 gives all ones in place of zero as the start of the search for a dead head in `gv_tc_arb`.
  The model of `dv/unit/tc_arb` checks the discarded class in every cycle, but the picks only differ
  while two classes have a dead head at once, and the random tests made a head dead with a chance
  of 2%. `test_dead_heads_together` makes half the heads dead and toggles pauses often, and it
  counts more than 100 cycles with the top class among several dead heads and more than 100 with a
  paused class among them. It passes on the design and kills M049 by a mismatch of the discarded
  class in its fourth cycle.
* M051 sets `cascade_take_r` of `gv_wheel` to one where it is cleared. All 25 tests of
  `dv/unit/wheel` (`test_wheel`, `test_walk` and `test_wheel_small`) pass, and the row is
  equivalent, with its reason in `waived.txt`.

M011 was killed by `test_set_thrash`, where a cut happened to issue while a command was in the
cut path. `test_command_passes_waiting_cut` now makes that happen on purpose (a command issues past
an older cut that waits for a completion of its QP), and on its own it kills M011 through the
assertion `a_np_valid_matches`.

M020, M032 and M040 change only which slot of the context cache gets a bank port first. They
survived `dv/unit/cache`, whose checks see results and not the grant order. `dv/unit/bank_sched`
checks every grant of `gv_bank_sched` against a cycle model of the precedence, clash and booking
rules of the cache unit page, and it kills all three.

The class arbiter was rebuilt after that. The lines of M048 and M049 are gone, so both rows left the
table, and `draw.py --count 2 --units gv_tc_arb`, seed 1, appended M054 (the reset of the output
register's valid and the turn, control) and M055 (an OR of the carry tree that gives the charged class's flags,
data). `run.py --all M054 M055` killed both in `test_tc_arb.test_model_random`, M054 by a grant
that the model expected at the port and M055 by the assertion `a_charge_positive`.

The pacer, allowance and timer-reciprocal rows M056 to M061 were drawn on the smaller units, and
all are killed by the units' own tests. Two earlier draws on `gv_timer_recip` hit dead logic (a
reset value of `busy_r` hidden by a pending flag, and a mask default that the loop below
overwrote). That logic was removed before any row was committed, and the unit was drawn again.

The wheel was rebuilt next around slot stacks in RAM, a cursor that follows wheel time, and a
cascade with its own level-0 set. The lines of M050 and M051 are gone, so both rows left the
table, and M051 left `waived.txt`. `draw.py` then appended one or two rows for each new or
rewritten wheel file (M062 to M068, `--test <unit>=unit/wheel`, seed 1). The rows of the wheel's
units, M024, M028, M030 and M052, M053 and M062 to M068, were run on c12def7 with `run.py --all --jobs 2`, seed 1,
before the files were formatted with Verible, which moved M062 to M064 by one line. All of them are
killed, by the same tests as before where the row is older, except M028, which survived again as
equivalent. Its reason in `waived.txt` still holds with three-entry head buffers.

The reaction-point arithmetic was rewritten next (a new catch-up pipeline, the byte step and
small changes to the cut and the alpha tables). The lines of M005 and M007 in `gv_catchup.sv` were
gone, so both rows left the table, and M006 moved to its new line. `draw.py --count 2` then
appended two rows each for `gv_catchup`, `gv_byte_step`, `gv_rp_cut` and `gv_alpha_decay` (M069 to
M075, seed 1, with `unit/rp` as the catching test). A further row put `<=` for `<` in the cut's clamp at
`RATE_MIN`, a line that was rewritten for timing before the row was run, so it left the table before it got an id in this table. The
rows were run with `run.py --all`, seed 1, on the commit in their run-on column. M069 survived and
is equivalent, with its reason in `waived.txt`. The other rows were killed, the two byte step rows
by the new `test_byte_step` of `dv/unit/rp`.
The register file was rebuilt next: the counters moved to a RAM with per-counter deltas, the
sweep rule to a shift-and-add check, and the write rules to `gv_reg_rules`. The lines of M001,
M004 and M034 are gone, so the three rows left the table, and a row drawn for the first form of
`gv_reg_rules` lost its line when the rules became bounds, before it was run. `draw.py` added two rows each for
`gv_reg_counters`, `gv_reg_sweep_rule` and `gv_regs`, and four for `gv_reg_rules` (M076 to M084).
The counter and sweep-rule rows are caught by the new benches `dv/unit/reg_counters` and
`dv/unit/reg_sweep_rule`, and the others by `test_regs`, except M081, which drops the fatal bit of
`IRQ_STATUS` and is caught by `test_errors`, the test that makes AXI errors. M039, M041, M044 and
M080 to M084 were run on the final register file (78895de), the sweeper, counter and sweep-rule
rows on d1d4448, whose files are the same. Every row is killed except M080, which adds a fourth
byte lane outside the 24-bit mask of `gv_reg_rules` and is equivalent (`waived.txt`). After these
runs the command start of `gv_regs` went back to its form on main (a start one cycle earlier had
changed the timing of three top-level tests), which moved the `gv_regs` rows by seven to 22 lines
and left their lines unchanged. They were not run again on that form.

The sweep rule then went back to its multiplier form, because the 21 wait states of the
shift-and-add form moved the start of the top-level tests' traffic. M079's line is gone with it,
so the row left the table, and M078 moved to the same text in the multiplier form.

The scheduler changed next: level 1 was split into two halves with a cascade each, level 0 got a
third set, the cursor a late stage, and the arbiter's class output index trees of its own. No
module was added, and the lines of M054, M055, M062, M063, M066 and M067 are all still there, on
new line numbers. The six rows were run with `run.py --all`, seed 1, on the commit in their run-on
column, and each was killed by the same test as before.

The reaction-point arithmetic was made smaller next: radix-4 reciprocal rows and narrower cap lanes
in the catch-up, its inner term carried less one, the stamp and `alpha_cut` no longer carried
beside the cut's catch-up, and a radix-4 cut multiply over a triple from the alpha tables. No row
lost its line. M006, M069, M070 and M073 to M075 were moved to their new lines, and `draw.py`,
seed 1, appended two rows for `gv_catchup`, one for `gv_rp_cut` and one for `gv_alpha_decay`
(`--test <unit>=unit/rp`), numbered M120 to M123. These ten rows were run with
`run.py --all --jobs 2`, seed 1, with the equivalent rows named so that they ran too.
M120 (an all-ones second step at `RMAX`) and M070 are killed by `test_catchup.test_random`,
M122 (the cut's op test inverted) and M073 by `test_rp_cut.test_reset_build`, and M123, M006,
M074 and M075 by `tb_alpha_exhaustive`. M069 survived again as equivalent. M121 survived too. It
adds an iteration to the threshold table of `product_far` for a leading one of the step at bit
20, which a 20-bit step never has, and a Yosys `sat` proof on a miter of the function in both
forms, over every count and step, finds no difference, so it is equivalent (`waived.txt`). That
makes six waived rows against the limit of two.

The periphery was then cut down: the sweep rule takes the interval a byte at a time, the error
registers read the miss unit's capture, the command path reads the register file's copy of the
command, and the receive intake keeps its two entries in place behind a head pointer. M078's line
is gone, so the row left the table. M039 and M044 had not been moved with the other `gv_regs` rows
after their run on 78895de, so `run.py --relocate` could not carry them, and they were moved by
hand to the `read_only` lines of `ERR_ADDR_LO` and `CMD_STATUS` that they always named. `draw.py
--count 2`, seed 1, then drew two rows each for `gv_reg_sweep_rule`, `gv_rx_intake` (with
`tests:test_np`) and `gv_cmd` (with `tests:test_cmd`), renumbered M140 to M145 and placed after the
register rows. The rows of the changed units (M039, M041, M044, M080 to M084 and M140 to M145) were
run with `run.py --all <ids> --jobs 2`, seed 1, on aeb9248. All are killed except M080, which stays
equivalent, and two that survived:

* M143 shows the head entry on `o_skid` in place of the second one. Only the context cache's entry
  rule looks at `o_skid`, and no top-level test notices it. The new bench `dv/unit/rx_intake`
  checks both entries in every cycle against a cycle model of the intake and kills M143 (and M142)
  in `test_lane_f_stalls`, so M143 now names that folder.
* M145 makes the retry back-off of `gv_cmd` count up, so a command that lane F answers with
  `CMD_ERR_STATE` tries again after two cycles instead of eight. The specification does not bound
  when such a command is retried, so no test built from it can see the difference. The unit page
  gives the eight-cycle back-off, and the assertion `a_retry_step` of `gv_cmd` now checks it, so
  `test_cmd.CmdTombstoneTableFull`, which fills the tombstone table, kills M145 through the
  assertion.

The read multiplexer, the address decode and the register classes of `gv_regs` then moved into
`gv_reg_map`, with their signals renamed to ports. The lines of M039, M044 (`read_only`) and M082
(`mapped`) are gone from `gv_regs`, so those rows left the table, and `run.py --relocate` moved the
rows whose lines only shifted (M041, M081, and M020 to M061 of other units, whose numbers had gone
stale earlier). `draw.py --count 3 --units gv_reg_map --test gv_reg_map=tests:test_regs`, seed 1,
drew M146 to M148, and M041, M081 and M146 to M148 were run with `run.py --all --jobs 3`, seed 1,
on 57f03b7. All five are killed, M148 (a read-only register made writable) by `RegAccess` and the
others by the reset values and the fill error.

The context arrays, the tags and the bank scheduler were then made smaller. Only the scheduler has
rows. Its lookups now read the tables and the decoded pending writes together, which moved M020
and M032 with `run.py --relocate`. M040 is one of two lines of the same text, and `--relocate`
could not tell them apart from its run-on commit, so it was moved by hand to the line that clears
`light_wait_r` on a grant, the line it always named. After the pending registers took their
offsets decoded and the alternate's bank beside the main one, `--relocate` moved M040 again. The
three rows were run with `run.py --jobs 2 M020 M032 M040`, seed 1, on 726c7a1, and
`test_cache_offsets` kills all three.

The ordering queue then moved into five modules (`gv_order_queue`, `gv_order_alloc`,
`gv_order_lists`, `gv_order_pick` and `gv_order_stream`). It had no rows, so no row moved or left
the table. `draw.py --count 4 --units gv_order_queue gv_order_alloc gv_order_lists gv_order_pick
gv_order_stream`, seed 1, with `unit/order_queue` as the catching test of each, drew M149 to M152,
and they were run with `run.py --all --jobs 2`, seed 1, on b69bbe3. M149, M150 and M152 are killed
by `test_random_light`. M151 only adds a loop iteration outside both lane arrays, so it is
equivalent (`waived.txt`).

The miss unit was then split into `gv_ctx_miss`, `gv_miss_table` and `gv_miss_read`. The lines of
M031 and M037 moved to `gv_miss_table.sv`, so their file and unit columns follow them, and
`run.py --relocate` moved M010 and M045 to their new lines. The four rows were run with
`run.py --all --jobs 2` and their ids on 3207e61, seed 1. M010, M031 and M037 were killed by
`test_random_small_cache` as before, and M045 survived as equivalent. Its reason still holds,
because the unit now selects the QPN of a read error by `captured_write_r` only once `captured_r`
is set, and both branches that set `captured_r` also write `captured_write_r`.

The dispatch stage then replaced the receive intake's buffer, the lane T skids and the entry rule,
so the rows on those lines left the table (M033, M035, M038, M142 and M143). `draw.py --count 6
--units gv_ctx_dispatch gv_issue_window gv_db_stages gv_lane_t gv_lane_t_light gv_rx_intake`, seed
1, with `unit/cache` as the catching test of each unit but the intake (`unit/rx_intake`), drew M153
to M158, and they were run with M011, M021 and M043 of the cut path and the one-port RAM wrapper
with `run.py --all --jobs 5`, seed 1, on 995c5e0. Eight are killed. M153, which lets the main slot take
a sweeper visit without window or park room, survived, because no test of `unit/cache` offered a
visit while the main window was full. `test_visit_at_full_window` now keeps visits offered while
completions wait in a full window behind cuts of their QPs, and kills it (run with `run.py --all
--jobs 2 M153`, seed 1, on 0e6871a, where the new test trips `a_no_overrun`).

## One-cycle chain and the passes of visits and completions

The one-cycle and seven-cycle chains, the oldest-ready pick of the cut queue and the passes of visits
and completions in lane T removed the lines of M040 and M159. `draw.py --seed 1` appended M161 and
M162 for `gv_cut_queue`, M163 and M164 for the new logic of `gv_cut_link` and M165 for
`gv_bank_sched`. The rows of every changed unit with rows (M006, M011, M020, M032, M043, M073 to
M075, M122, M123, M153 to M157, M160 to M165) were run with `run.py --all --jobs 4` and `--jobs 5`,
seed 1, on 220de2e. All are killed except M164, which is equivalent (see `waived.txt`).

The pacer's and the allowance's products then took their rows in carry-save form with one prefix
add from the new `gv_arith_pkg`, the catch-up's first-stage subtractions became prefix adds, lane T
formed the sweep's age test as compares against a range and kept its own copies of the cut pipe's
write stage and the marked-visit drop, and the main slot registered its configuration. M056's line
is gone with the allowance's chain of adds, so the row moved to the line that adds each row into
the carry-save words, with the row negated, which is the same fault. `run.py --relocate` moved M057
to M059, M069, M070, M120, M121, M153 and M157 to their new lines. M056 was run with
`run.py --all --jobs 1 M056`, seed 1, on 90f5206, and `test_pacer.test_rate_sweep` kills it. The
moved rows were not run again.

The node pool then compared every class with the quota register itself instead of a copy, so M030
moved to that compare with the same fault, and `run.py --relocate` moved M155 of the dispatch
stage. Neither was run again.

## Units in CI

The cut queue of lane F moved into its own module, `gv_cut_queue`, with a bench of its own in
`dv/unit/cut_queue`. No row lost its line. `draw.py --count 2`, seed 1, appended M159 and M160 for
the new module, and both are killed by `test_release_beside_push`.

`make mutants` runs the rows of the units in `enabled.txt`. A unit can be listed once its own
tests pass and every row of it is killed or equivalent. The CI already takes longer than the ten
minutes it aims at, so of the units that became complete only `gv_bank_sched`, whose rows are the
shortest, was added. The others can join when the CI has room. The times below were taken with two
jobs on a loaded machine, each one a mutated copy built and run until its first failing test.

| unit | rows | folder | time per row | in CI |
|------|------|--------|--------------|-------|
| gv_fifo | M022 | unit/gv_fifo | 3.4 min | yes |
| gv_catchup | M070, M120 (M069, M121 equivalent) | unit/rp | 4.7 to 7.6 min | yes |
| gv_alpha_decay | M006, M074, M075, M123 | unit/rp | 1.5 to 2.2 min | yes |
| gv_ctx_wb | M010 | unit/ctx_miss | 3.6 min | yes |
| gv_tombstones | M024 | unit/wheel | 4.0 min | yes |
| gv_node_pool | M030 | unit/wheel | 3.7 min | yes |
| gv_bank_sched | M020, M032, M165 | unit/bank_sched | 1.4 to 1.8 min | yes |
| gv_miss_table | M031, M037 | unit/ctx_miss | 3.5 to 3.9 min | no, time |
| gv_ctx_miss | (M045 equivalent) | unit/ctx_miss | | no, time |
| gv_ram_1rw | M021 | unit/gv_ram_1rw | 3.8 min | no, time |
| gv_cut_path | M011, M043 | unit/cache | 4.4 to 5.7 min | no, time |
| gv_lane_t | M153, M157 | unit/cache | 3.9 to 11.5 min | no, time |
| gv_lane_t_light | M154 | unit/cache | 4.2 min | no, time |
| gv_ctx_dispatch | M155 | unit/cache | 3.8 min | no, time |
| gv_issue_window | M156 | unit/cache | 3.9 min | no, time |
| gv_ready_lists | M052, M053 (M028 equivalent) | unit/wheel | 3.6 to 4.2 min | no, time |
| gv_regs | M041 (M081 in tests:test_errors) | tests:test_regs | 4.8 to 5.4 min | no, time |
| gv_reg_map | M146, M147, M148 | tests:test_regs | about 5 min | no, time |
| gv_order_pick | M149, M152 | unit/order_queue | 3.1 to 5.6 min | no, time |
| gv_order_lists | M150 | unit/order_queue | 3.2 min | no, time |
| gv_order_alloc | (M151 equivalent) | unit/order_queue | 10 min | no, time |
| gv_reg_rules | M083, M084 (M080 equivalent) | tests:test_regs | 4.6 to 4.8 min | no, time |
| gv_rx_intake | M158 | unit/rx_intake | 1.1 min | no, time |
| gv_cmd | M144, M145 | tests:test_cmd | 6.2 to 8.4 min | no, time |
| gv_reg_counters | M076, M077 | unit/reg_counters | 1.9 to 2.1 min | no, time |
| gv_reg_sweep_rule | M140, M141 | unit/reg_sweep_rule | 1.5 min | no, time |
| gv_ready_lists | M052, M053 (M028 equivalent) | unit/wheel | 1.9 to 3.1 min | no, time |
| gv_sweeper | M046, M047 | unit/sweeper | 0.9 to 1.0 min | no, time |
| gv_tc_arb | M054, M055 | unit/tc_arb | 1.8 to 1.9 min | no, time |
| gv_pacer | M057, M058, M059 | unit/pacer | 1.6 to 1.9 min | no, time |
| gv_allowance | M056 | unit/pacer | 1.9 min | no, time |
| gv_timer_recip | M060, M061 | unit/rp | 4.0 to 4.2 min | no, time |
| gv_wheel | M068 | unit/wheel | 4.0 min | no, time |
| gv_wheel_levels | M062, M063 | unit/wheel | 2.2 to 3.4 min | no, time |
| gv_slot_lists | M064, M065 | unit/wheel | 2.2 to 3.5 min | no, time |
| gv_wheel_cascade | M066 | unit/wheel | 2.4 min | no, time |
| gv_wheel_cursor | M067 | unit/wheel | 2.9 min | no, time |
| gv_byte_step | M071, M072 | unit/rp | 7.6 to 8.0 min | no, time |
| gv_rp_cut | M073, M122 | unit/rp | 2.3 to 2.4 min | no, time |
| gv_cut_queue | M160, M161, M162 | unit/cut_queue | 0.2 to 0.3 min | yes |
| gv_cut_link | M163 (M164 equivalent) | unit/rp | 2.4 min | no, time |
