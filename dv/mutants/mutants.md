# Mutants

These are deliberate test bugs. Each row is a one-line fault in the RTL that
`run.py` applies to a copy of `rtl/` (never to the product) before it runs the
row's catching test, which must then fail. Rows are drawn by `draw.py` and only
ever appended. A row is removed only when it does not build or its line is gone.

| id | unit | file | line | old | new | kind | test |
|----|------|------|------|-----|-----|------|------|
| M001 | gv_regs | rtl/gv_reg_counters.sv | 31 | `counter_inc[index] = '0;` | `counter_inc[index] = '1;` | control | tests:test_regs |
| M002 | gv_regs | rtl/gv_regs.sv | 512 | `end else if (!i_pwrite) begin` | `end else if (i_pwrite) begin` | control | tests:test_regs |
| M003 | gv_regs | rtl/gv_regs.sv | 515 | `o_pslverr = 1'b1;` | `o_pslverr = 1'b0;` | data | tests:test_regs |
| M004 | gv_regs | rtl/gv_regs.sv | 436 | `rule_fail = (cand_tb_shift > 4'(TB_SHIFT_MAX));` | `rule_fail = (cand_tb_shift >= 4'(TB_SHIFT_MAX));` | data | tests:test_regs |
| M005 | gv_catchup | rtl/gv_catchup.sv | 331 | `assign case2 = !case1 && seg_a_pos && seg_d_nonneg;` | `assign case2 = case1 && seg_a_pos && seg_d_nonneg;` | control | unit/rp |
| M006 | gv_alpha_decay | rtl/gv_alpha_decay.sv | 262 | `if (start) begin` | `if (!(start)) begin` | control | unit/rp |
| M007 | gv_catchup | rtl/gv_catchup.sv | 328 | `assign seg_d_nonneg = !seg_d[WIDE_W-1];` | `assign seg_d_nonneg = seg_d[WIDE_W-1];` | data | unit/rp |
| M008 | gv_ctx_wb | rtl/gv_ctx_wb.sv | 225 | `if (!i_rst_n) begin` | `if (!(!i_rst_n)) begin` | control | unit/ctx_miss |
| M009 | gv_ctx_miss | rtl/gv_ctx_miss.sv | 307 | `pick_valid_r <= 1'b0;` | `pick_valid_r <= 1'b1;` | control | unit/ctx_miss |
| M010 | gv_ctx_wb | rtl/gv_ctx_wb.sv | 125 | `else run_r <= 1'b1;` | `else run_r <= 1'b0;` | data | unit/ctx_miss |
| M011 | gv_cut_path | rtl/gv_cut_path.sv | 238 | `if (pipe_valid_r[1] && pipe_r[1].cmd) begin` | `if (pipe_valid_r[1] \|\| pipe_r[1].cmd) begin` | control | unit/cache |
| M012 | gv_ctx_arrays | rtl/gv_ctx_arrays.sv | 213 | `assign tx_we = \|tx_write_hit[bank];` | `assign tx_we = &tx_write_hit[bank];` | control | unit/cache |
| M013 | gv_lane_t_light | rtl/gv_lane_t_light.sv | 483 | `if (!i_rst_n) begin` | `if (!(!i_rst_n)) begin` | control | unit/cache |
| M014 | gv_bank_sched | rtl/gv_bank_sched.sv | 50 | `\|\| (same_bank && first.tx_write && second.tx_write` | `&& (same_bank && first.tx_write && second.tx_write` | control | unit/cache |
| M015 | gv_cut_path | rtl/gv_cut_path.sv | 340 | `if (!qp_valid) begin` | `if (!(!qp_valid)) begin` | control | unit/cache |
| M016 | gv_cut_path | rtl/gv_cut_path.sv | 116 | `for (int slot = LOOKAHEAD - 1; slot >= 0; slot--) begin` | `for (int slot = LOOKAHEAD + 1; slot >= 0; slot--) begin` | data | unit/cache |
| M017 | gv_lane_t_light | rtl/gv_lane_t_light.sv | 254 | `for (int step = 0; step < WAYS; step++) begin` | `for (int step = 0; step <= WAYS; step++) begin` | data | unit/cache |
| M018 | gv_lane_t | rtl/gv_lane_t.sv | 524 | `sum = {1'b0, step2_r.rp.rc} + step2_r.rt_capped;` | `sum = {1'b1, step2_r.rp.rc} + step2_r.rt_capped;` | data | unit/cache |
| M019 | gv_lane_f | rtl/gv_lane_f.sv | 218 | `cmd_block_r <= 1'b0;` | `cmd_block_r <= 1'b1;` | data | unit/cache |
| M020 | gv_bank_sched | rtl/gv_bank_sched.sv | 54 | `assign main_aged  = (main_wait_r >= AGE_W'(MAIN_AGE_LIMIT));` | `assign main_aged  = (main_wait_r > AGE_W'(MAIN_AGE_LIMIT));` | data | unit/cache |
| M021 | gv_ram_1rw | rtl/gv_ram_1rw.sv | 92 | `.i_en   (i_en && (row_sel == ROW_W'(row))),` | `.i_en   (i_en \|\| (row_sel == ROW_W'(row))),` | control | unit/gv_ram_1rw |
| M022 | gv_fifo | rtl/gv_fifo.sv | 109 | `assign ram_read = (stored_r != '0) && (buffer_room != '0);` | `assign ram_read = (stored_r != '0) \|\| (buffer_room != '0);` | control | unit/gv_fifo |
| M023 | gv_ram_1rw | rtl/gv_ram_1rw.sv | 40 | `for (int shape = 0; shape < SHAPES; shape++) begin` | `for (int shape = 0; shape <= SHAPES; shape++) begin` | data | unit/gv_ram_1rw |
| M024 | gv_tombstones | rtl/gv_tombstones.sv | 43 | `if (!valid_r[entry]) free_index = INDEX_W'(entry);` | `if (valid_r[entry]) free_index = INDEX_W'(entry);` | control | unit/wheel |
| M025 | gv_slot_lists | rtl/gv_slot_lists.sv | 48 | `if (i_take_valid) begin` | `if (!(i_take_valid)) begin` | control | unit/wheel |
| M026 | gv_sweeper | rtl/gv_sweeper.sv | 66 | `if (accepted && last_qpn) begin` | `if (accepted \|\| last_qpn) begin` | control | unit/sweeper |
| M027 | gv_sweeper | rtl/gv_sweeper.sv | 46 | `end else if (!visit_valid_r) begin` | `end else if (!(!visit_valid_r)) begin` | control | unit/sweeper |
| M028 | gv_ready_lists | rtl/gv_ready_lists.sv | 200 | `refill_chase_r <= 1'b0;` | `refill_chase_r <= 1'b1;` | data | unit/wheel |
| M029 | gv_wheel_cursor | rtl/gv_wheel_cursor.sv | 98 | `assign words_above = word_occupied & ~((WORDS'(2) << word_offset) - WORDS'(1));` | `assign words_above = word_occupied & ~((WORDS'(2) << word_offset) + WORDS'(1));` | data | unit/wheel |
| M030 | gv_node_pool | rtl/gv_node_pool.sv | 61 | `assign quota_ok = (used_r[i_alloc_tc] < i_cfg.node_quota[i_alloc_tc]);` | `assign quota_ok = (used_r[i_alloc_tc] <= i_cfg.node_quota[i_alloc_tc]);` | data | unit/wheel |

## Results

Every row has now been run once with `python3 dv/mutants/run.py --all`, seed 1. Rows M001 to M010,
M012 and M024 to M030 were run together in a clean clone with `BUILD_DIR` set by the calling make,
which is the case that used to make the `dv/unit/rp` baseline look failed. Every baseline passed.
The other rows come from the run before it.

| result | ids |
|--------|-----|
| killed | M001, M002, M003, M004, M005, M006, M007, M008, M009, M010, M013, M015, M018, M019, M021, M022, M024, M025, M026, M027, M029, M030 |
| killed by an RTL assertion (`a_np_valid_matches` for M012) | M012 |
| survived, each needs a new test or an equivalence proof | M011, M014, M016, M017, M020, M023, M028 |

The units in `enabled.txt` are those whose rows are all killed. `run.py` finds a row by its old
text: at the recorded line if it still reads so, or else at the one line of the file with exactly
that text. A row whose text is missing or ambiguous is reported as line gone, which fails the run.
After the RAM wrapper change M021, M022 and M023 sit at lines 107, 111 and 55, and
`run.py --relocate` rewrites such line numbers and lists the gone rows.
