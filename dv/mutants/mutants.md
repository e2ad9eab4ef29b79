# Mutants

These are deliberate test bugs. Each row is a one-line fault in the RTL that
`run.py` applies to a copy of `rtl/` (never to the product) before it runs the
row's catching test, which must then fail. Rows are drawn by `draw.py` and only
ever appended. A row is removed only when it does not build or its line is gone.

| id | unit | file | line | old | new | kind | test |
|----|------|------|------|-----|-----|------|------|
| M001 | gv_regs | rtl/gv_reg_counters.sv | 31 | `counter_inc[index] = '0;` | `counter_inc[index] = '1;` | control | tests:test_regs |
| M004 | gv_regs | rtl/gv_regs.sv | 484 | `rule_fail = (cand_tb_shift > 4'(TB_SHIFT_MAX));` | `rule_fail = (cand_tb_shift >= 4'(TB_SHIFT_MAX));` | data | tests:test_regs |
| M005 | gv_catchup | rtl/gv_catchup.sv | 340 | `assign case2 = !case1 && seg_a_pos && seg_d_nonneg;` | `assign case2 = case1 && seg_a_pos && seg_d_nonneg;` | control | unit/rp |
| M006 | gv_alpha_decay | rtl/gv_alpha_decay.sv | 262 | `if (start) begin` | `if (!(start)) begin` | control | unit/rp |
| M007 | gv_catchup | rtl/gv_catchup.sv | 337 | `assign seg_d_nonneg = !seg_d[WIDE_W-1];` | `assign seg_d_nonneg = seg_d[WIDE_W-1];` | data | unit/rp |
| M010 | gv_ctx_wb | rtl/gv_ctx_wb.sv | 144 | `else run_r <= 1'b1;` | `else run_r <= 1'b0;` | data | unit/ctx_miss |
| M011 | gv_cut_path | rtl/gv_cut_path.sv | 244 | `if (pipe_valid_r[1] && pipe_r[1].cmd) begin` | `if (pipe_valid_r[1] \|\| pipe_r[1].cmd) begin` | control | unit/cache |
| M016 | gv_cut_path | rtl/gv_cut_path.sv | 120 | `for (int slot = LOOKAHEAD - 1; slot >= 0; slot--) begin` | `for (int slot = LOOKAHEAD + 1; slot >= 0; slot--) begin` | data | unit/cache |
| M020 | gv_bank_sched | rtl/gv_bank_sched.sv | 44 | `assign main_aged  = (main_wait_r >= AGE_W'(MAIN_AGE_LIMIT));` | `assign main_aged  = (main_wait_r > AGE_W'(MAIN_AGE_LIMIT));` | data | unit/cache |
| M021 | gv_ram_1rw | rtl/gv_ram_1rw.sv | 107 | `.i_en   (i_en && (row_sel == ROW_W'(row))),` | `.i_en   (i_en \|\| (row_sel == ROW_W'(row))),` | control | unit/gv_ram_1rw |
| M022 | gv_fifo | rtl/gv_fifo.sv | 111 | `assign ram_read = (stored_r != '0) && (buffer_room != '0);` | `assign ram_read = (stored_r != '0) \|\| (buffer_room != '0);` | control | unit/gv_fifo |
| M023 | gv_ram_1rw | rtl/gv_ram_1rw.sv | 55 | `for (int shape = 0; shape < SHAPES; shape++) begin` | `for (int shape = 0; shape <= SHAPES; shape++) begin` | data | unit/gv_ram_1rw |
| M024 | gv_tombstones | rtl/gv_tombstones.sv | 43 | `if (!valid_r[entry]) free_index = INDEX_W'(entry);` | `if (valid_r[entry]) free_index = INDEX_W'(entry);` | control | unit/wheel |
| M028 | gv_ready_lists | rtl/gv_ready_lists.sv | 204 | `refill_chase_r <= 1'b0;` | `refill_chase_r <= 1'b1;` | data | unit/wheel |
| M030 | gv_node_pool | rtl/gv_node_pool.sv | 61 | `assign quota_ok = (used_r[i_alloc_tc] < i_cfg.node_quota[i_alloc_tc]);` | `assign quota_ok = (used_r[i_alloc_tc] <= i_cfg.node_quota[i_alloc_tc]);` | data | unit/wheel |
| M031 | gv_ctx_miss | rtl/gv_ctx_miss.sv | 661 | `if (alloc_onehot[s]) begin` | `if (!(alloc_onehot[s])) begin` | control | unit/ctx_miss |
| M032 | gv_bank_sched | rtl/gv_bank_sched.sv | 75 | `\|\| (same_bank && i_req[first].tx_write && i_req[second].tx_write` | `\|\| (same_bank \|\| i_req[first].tx_write && i_req[second].tx_write` | control | unit/cache |
| M033 | gv_lane_t_light | rtl/gv_lane_t_light.sv | 224 | `assign o_rpl_ready = !i_block && can_take;` | `assign o_rpl_ready = i_block && can_take;` | control | unit/cache |
| M034 | gv_regs | rtl/gv_regs.sv | 517 | `(cmd_busy \|\| (merged[2:0] < OP_CREATE) \|\| (merged[2:0] > OP_SCRUB));` | `(cmd_busy \|\| (merged[2:0] <= OP_CREATE) \|\| (merged[2:0] > OP_SCRUB));` | control | tests:test_regs |
| M035 | gv_lane_f | rtl/gv_lane_f.sv | 167 | `assign replay_ok = !i_block && can_take && (cut_room \|\| !uses_cut(` | `assign replay_ok = !i_block && can_take \|\| (cut_room \|\| !uses_cut(` | control | unit/cache |
| M037 | gv_ctx_miss | rtl/gv_ctx_miss.sv | 356 | `if (!i_rst_n) begin` | `if (!(!i_rst_n)) begin` | control | unit/ctx_miss |
| M038 | gv_lane_t | rtl/gv_lane_t.sv | 236 | `assign o_rpl_ready = !i_block && can_take;` | `assign o_rpl_ready = i_block && can_take;` | control | unit/cache |
| M039 | gv_regs | rtl/gv_regs.sv | 349 | `read_only  = 1'b1;` | `read_only  = 1'b0;` | data | tests:test_regs |
| M040 | gv_bank_sched | rtl/gv_bank_sched.sv | 234 | `light_wait_r <= '0;` | `light_wait_r <= '1;` | data | unit/cache |
| M041 | gv_regs | rtl/gv_regs.sv | 696 | `cmd_arg_r <= '0;` | `cmd_arg_r <= '1;` | data | tests:test_regs |
| M042 | gv_regs | rtl/gv_regs.sv | 164 | `APB_IDLE  = 1'b0,` | `APB_IDLE  = 1'b1,` | data | tests:test_regs |
| M043 | gv_cut_path | rtl/gv_cut_path.sv | 308 | `np_result.line.hold.cut_live = 1'b1;` | `np_result.line.hold.cut_live = 1'b0;` | data | unit/cache |
| M044 | gv_regs | rtl/gv_regs.sv | 428 | `read_only = 1'b1;` | `read_only = 1'b0;` | data | tests:test_regs |
| M045 | gv_ctx_miss | rtl/gv_ctx_miss.sv | 693 | `captured_write_r <= 1'b0;` | `captured_write_r <= 1'b1;` | data | unit/ctx_miss |

## Results

The redesign of the miss path, the cache core, the register file, the arrays and the wheel removed
the lines of fifteen rows (M002, M003, M008, M009, M012 to M015, M017 to M019, M025 to M027 and
M029), which left the table under the rules above. `draw.py` then appended M031 to M045 over the same
units. `run.py` finds a row by its old text: at the recorded line if it still reads so, or else at
the one line of the file with exactly that text, and `run.py --relocate` rewrote the line numbers of
the rows that had moved.

The rows of the units in `enabled.txt` were run again on the redesigned RTL with
`python3 dv/mutants/run.py`, seed 1: M005, M006, M007, M010, M022, M024 and M030 are all killed.
Earlier runs, before the redesign, give the rest.

| result | ids |
|--------|-----|
| killed (run on the redesigned RTL) | M005, M006, M007, M010, M022, M024, M030 |
| killed before the redesign, not run since | M001, M004, M021 |
| survived before the redesign, each needs a new test or an equivalence proof | M011, M016, M020, M023, M028 |
| not run yet | M031 to M045 |

A unit joins `enabled.txt` once its own tests pass and every row of it has been run and killed, so
the units with rows in the last two groups are not enabled.
